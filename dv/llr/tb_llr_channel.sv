// =============================================================================
// tb_llr_channel.sv : lossy flit channel with delay for the llr bench
// =============================================================================

module tb_llr_channel
  import thc_pkg::*;
(
    input  logic     clk_i,
    input  logic     flush_i,
    input  logic     in_valid_i,
    input  payload_t in_payload_i,
    output logic     out_valid_o,
    output payload_t out_payload_o,
    output logic     out_uncorrectable_o
);

  typedef struct {
    payload_t    payload;
    longint unsigned due;
  } entry_t;

  // knobs, set by the test
  int unsigned     latency = 4;
  int unsigned     drop_pct = 0;
  int unsigned     uncorr_pct = 0;
  int unsigned     flip_pct = 0;

  // statistics
  int unsigned     sent = 0;
  int unsigned     dropped = 0;
  int unsigned     marked = 0;
  int unsigned     flipped = 0;

  entry_t          queue          [$];
  longint unsigned cycle = 0;

  initial begin
    out_valid_o         = 1'b0;
    out_payload_o       = '0;
    out_uncorrectable_o = 1'b0;
  end

  // flip one to three bits, or a burst of up to 32 bits, anywhere in the payload
  function automatic payload_t corrupt(payload_t payload);
    payload_t    result = payload;
    int unsigned position;
    if ($urandom_range(3) == 0) begin
      logic [31:0] burst;
      burst = $urandom() | 32'h1;
      position = $urandom_range(PayloadBits - 32);
      for (int unsigned i = 0; i < 32; i++) begin
        result[position+i] ^= burst[i];
      end
    end else begin
      int unsigned flips = $urandom_range(3, 1);
      int unsigned taken[$];
      while (taken.size() < flips) begin
        position = $urandom_range(PayloadBits - 1);
        if (!(position inside {taken})) begin
          taken.push_back(position);
          result[position] ^= 1'b1;
        end
      end
    end
    return result;
  endfunction

  always @(posedge clk_i) begin
    cycle++;
    if (flush_i) begin
      queue.delete();
    end else if (in_valid_i) begin
      queue.push_back('{payload: in_payload_i, due: cycle + latency});
      sent++;
    end

    out_valid_o         <= 1'b0;
    out_uncorrectable_o <= 1'b0;
    if (!flush_i && queue.size() > 0 && queue[0].due <= cycle) begin
      entry_t entry;
      entry = queue.pop_front();
      if ($urandom_range(99) < drop_pct) begin
        dropped++;
      end else begin
        out_valid_o   <= 1'b1;
        out_payload_o <= entry.payload;
        if ($urandom_range(99) < uncorr_pct) begin
          out_uncorrectable_o <= 1'b1;
          out_payload_o       <= corrupt(entry.payload);
          marked++;
        end else if ($urandom_range(99) < flip_pct) begin
          out_payload_o <= corrupt(entry.payload);
          flipped++;
        end
      end
    end
  end

endmodule
