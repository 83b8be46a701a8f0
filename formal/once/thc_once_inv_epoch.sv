// =============================================================================
// thc_once_inv_epoch.sv : epoch counter invariants of out_trk
// =============================================================================

`include "thc_assert.svh"

// An entry is live from the cycle after its allocation, while the bank still
// holds the state write in alloc_q, to the cycle its free is in the result
// stage. The counters take an allocation a cycle after the bank does, through
// added_q, and a free a cycle after the state has gone back to ENT_FREE, so
// the counter of an epoch plus the allocations in added_q equals its live
// entries. The payload epoch of a live entry is the one the checker recorded
// at the allocation, which makes the epoch of every free the right one.
module thc_once_inv_epoch
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter bit Given = 1'b0,
    localparam int unsigned Entries = OutTrkEntries,
    localparam int unsigned CountW = OpenCntW + 1
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // any epoch, held from the reset on, left open by the bind
    input epoch_t                                                watch_i,
    // checker
    input epoch_t       [   Entries-1:0]                         entry_epoch_i,
    input logic         [           1:0]                         armed_i,
    input epoch_t       [           1:0]                         epoch_hist_i,
    // counters
    input logic         [           2:0]                         added_i,
    input epoch_t                                                added_epoch_i,
    input logic         [ NumEpochs-1:0][OpenCntW-1:0]           epoch_open_i,
    input logic         [  OpenCntW-1:0]                         open_i,
    input logic         [NumStreams-1:0][         1:0]           free_valid_i,
    input epoch_t       [NumStreams-1:0][         1:0]           free_epoch_i,
    // bank 0
    input entry_state_e                                          state0_i      [BankEntries],
    input logic         [           1:0]                         alloc0_i,
    input logic         [      RowW-1:0]                         alloc_row0_i  [          2],
    input entry_state_e                                          alloc_state0_i[          2],
    input logic         [           1:0][         1:0]           free_push0_i,
    input logic         [           1:0][         1:0][RowW-1:0] free_row0_i,
    input logic                                                  look_valid0_i,
    input logic                                                  look_free0_i,
    input logic                                                  look_parity0_i,
    input entry_t       [           1:0]                         look_entry0_i,
    input logic                                                  wb_valid0_i,
    input logic                                                  wb_discard0_i,
    input logic         [  BankIdxW-1:0]                         wb_index0_i,
    input entry_t       [           1:0]                         wb_entry0_i,
    input logic         [ EntryBits-1:0]                         look_mem00_i  [       Rows],
    input logic         [ EntryBits-1:0]                         look_mem01_i  [       Rows],
    input logic         [ EntryBits-1:0]                         wb_mem00_i    [       Rows],
    input logic         [ EntryBits-1:0]                         wb_mem01_i    [       Rows],
    // bank 1
    input entry_state_e                                          state1_i      [BankEntries],
    input logic         [           1:0]                         alloc1_i,
    input logic         [      RowW-1:0]                         alloc_row1_i  [          2],
    input entry_state_e                                          alloc_state1_i[          2],
    input logic         [           1:0][         1:0]           free_push1_i,
    input logic         [           1:0][         1:0][RowW-1:0] free_row1_i,
    input logic                                                  look_valid1_i,
    input logic                                                  look_free1_i,
    input logic                                                  look_parity1_i,
    input entry_t       [           1:0]                         look_entry1_i,
    input logic                                                  wb_valid1_i,
    input logic                                                  wb_discard1_i,
    input logic         [  BankIdxW-1:0]                         wb_index1_i,
    input entry_t       [           1:0]                         wb_entry1_i,
    input logic         [ EntryBits-1:0]                         look_mem10_i  [       Rows],
    input logic         [ EntryBits-1:0]                         look_mem11_i  [       Rows],
    input logic         [ EntryBits-1:0]                         wb_mem10_i    [       Rows],
    input logic         [ EntryBits-1:0]                         wb_mem11_i    [       Rows]
);

  typedef logic [OutIdW-1:0] index_t;

  // bank views
  entry_state_e [NumStreams-1:0][BankEntries-1:0]                     state;
  logic         [NumStreams-1:0][            1:0]                     pending;
  logic         [NumStreams-1:0][            1:0][RowW-1:0]           pending_row;
  entry_state_e [NumStreams-1:0][            1:0]                     pending_state;
  logic         [NumStreams-1:0][            1:0][     1:0]           free_push;
  logic         [NumStreams-1:0][            1:0][     1:0][RowW-1:0] free_row;
  logic         [NumStreams-1:0]                                      look_free;
  logic         [NumStreams-1:0]                                      look_parity;
  epoch_t       [NumStreams-1:0]                                      look_epoch;
  logic         [NumStreams-1:0]                                      wb_free;
  logic         [NumStreams-1:0][   BankIdxW-1:0]                     wb_index;
  epoch_t       [NumStreams-1:0]                                      wb_epoch;
  entry_t       [NumStreams-1:0][            1:0][Rows-1:0]           look_mem;
  entry_t       [NumStreams-1:0][            1:0][Rows-1:0]           wb_mem;

  always_comb begin
    for (int unsigned entry = 0; entry < BankEntries; entry++) begin
      state[0][entry] = state0_i[entry];
      state[1][entry] = state1_i[entry];
    end
    for (int unsigned parity = 0; parity < 2; parity++) begin
      pending[0][parity]       = alloc0_i[parity];
      pending[1][parity]       = alloc1_i[parity];
      pending_row[0][parity]   = alloc_row0_i[parity];
      pending_row[1][parity]   = alloc_row1_i[parity];
      pending_state[0][parity] = alloc_state0_i[parity];
      pending_state[1][parity] = alloc_state1_i[parity];
    end
    for (int unsigned row = 0; row < Rows; row++) begin
      look_mem[0][0][row] = entry_t'(look_mem00_i[row]);
      look_mem[0][1][row] = entry_t'(look_mem01_i[row]);
      look_mem[1][0][row] = entry_t'(look_mem10_i[row]);
      look_mem[1][1][row] = entry_t'(look_mem11_i[row]);
      wb_mem[0][0][row]   = entry_t'(wb_mem00_i[row]);
      wb_mem[0][1][row]   = entry_t'(wb_mem01_i[row]);
      wb_mem[1][0][row]   = entry_t'(wb_mem10_i[row]);
      wb_mem[1][1][row]   = entry_t'(wb_mem11_i[row]);
    end
    free_push     = {free_push1_i, free_push0_i};
    free_row      = {free_row1_i, free_row0_i};
    look_free[0]  = look_valid0_i && look_free0_i;
    look_free[1]  = look_valid1_i && look_free1_i;
    look_parity   = {look_parity1_i, look_parity0_i};
    look_epoch[0] = look_entry0_i[look_parity0_i].epoch;
    look_epoch[1] = look_entry1_i[look_parity1_i].epoch;
    wb_free[0]    = wb_valid0_i && wb_discard0_i;
    wb_free[1]    = wb_valid1_i && wb_discard1_i;
    wb_index      = {wb_index1_i, wb_index0_i};
    wb_epoch[0]   = wb_entry0_i[wb_index0_i[0]].epoch;
    wb_epoch[1]   = wb_entry1_i[wb_index1_i[0]].epoch;
  end

  // ===========================================================================
  // Open entries and counts
  // ===========================================================================

  logic [Entries-1:0] live;

  // The counter of one epoch, or the open count less that counter, against
  // the live entries of that epoch or of all others.
  function automatic logic counts_of(epoch_t epoch, logic same);
    logic [CountW-1:0] count;
    logic [CountW-1:0] counted;
    count = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (live[entry] && ((entry_epoch_i[entry] == epoch) == same)) begin
        count = count + 1'b1;
      end
    end
    counted = same ? CountW'(epoch_open_i[epoch]) : CountW'(open_i) - CountW'(epoch_open_i[epoch]);
    if ((added_epoch_i == epoch) == same) begin
      counted = counted + CountW'(added_i);
    end
    return counted == count;
  endfunction

  logic [   Entries-1:0]           open;
  logic [   Entries-1:0]           waiting;
  logic [   Entries-1:0]           epoch_ok;
  logic [NumStreams-1:0][1:0]      pending_ok;
  logic [NumStreams-1:0][1:0][1:0] push_ok;
  logic [NumStreams-1:0]           look_ok;
  logic [NumStreams-1:0]           wb_ok;
  logic [ NumEpochs-1:0]           count_ok;
  logic [ NumEpochs-1:0]           other_ok;
  logic [    CountW-1:0]           pending_count;
  logic [    CountW-1:0]           open_count;

  always_comb begin
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned local_index = 0; local_index < BankEntries; local_index++) begin
        index_t entry;
        logic parity;
        logic [RowW-1:0] row;
        entry = index_t'({1'(bank), BankIdxW'(local_index)});
        parity = local_index[0];
        row = RowW'(local_index >> 1);
        open[entry] = state[bank][local_index] != ENT_FREE;
        waiting[entry] = pending[bank][parity] && pending_row[bank][parity] == row;
        epoch_ok[entry] = !(open[entry] || waiting[entry])
            || (look_mem[bank][parity][row].epoch == entry_epoch_i[entry]
                && wb_mem[bank][parity][row].epoch == entry_epoch_i[entry]);
      end
    end

    pending_count = '0;
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        index_t entry;
        entry = index_t'({1'(bank), bank_index(pending_row[bank][parity], 1'(parity))});
        pending_ok[bank][parity] = !pending[bank][parity]
            || (entry_epoch_i[entry] == added_epoch_i
                && (pending_state[bank][parity] == ENT_READ
                    || pending_state[bank][parity] == ENT_UPGRADE
                    || pending_state[bank][parity] == ENT_WB_DATA));
        if (pending[bank][parity]) begin
          pending_count = pending_count + 1'b1;
        end
      end
    end

    // A free in the result stage is pushed to its row list in the same cycle.
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        push_ok[bank][parity][0] = free_push[bank][parity][0]
            == (look_free[bank] && look_parity[bank] == 1'(parity));
        push_ok[bank][parity][1] = free_push[bank][parity][1]
            == (wb_free[bank] && wb_index[bank][0] == 1'(parity));
      end
      look_ok[bank] = !look_free[bank]
          || (free_epoch_i[bank][0] == look_epoch[bank] && free_valid_i[bank][0]
              && look_epoch[bank] == entry_epoch_i[index_t'({1'(bank), bank_index(
          free_row[bank][look_parity[bank]][0], look_parity[bank])})]);
      wb_ok[bank] = !wb_free[bank]
          || (free_epoch_i[bank][1] == wb_epoch[bank] && free_valid_i[bank][1]
              && free_row[bank][wb_index[bank][0]][1] == index_row(wb_index[bank]) &&
          wb_epoch[bank] == entry_epoch_i[index_t'({1'(bank), wb_index[bank]})]);
    end

    // Each entry stays at its own place in the sums from the allocation to
    // the cycle its free leaves the result stage.
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned local_index = 0; local_index < BankEntries; local_index++) begin
        index_t entry;
        logic parity;
        logic [RowW-1:0] row;
        entry  = index_t'({1'(bank), BankIdxW'(local_index)});
        parity = local_index[0];
        row    = RowW'(local_index >> 1);
        live[entry] = open[entry] || waiting[entry];
        for (int unsigned port = 0; port < 2; port++) begin
          if (free_push[bank][parity][port] && free_row[bank][parity][port] == row) begin
            live[entry] = 1'b1;
          end
        end
      end
    end

    open_count = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (live[entry]) begin
        open_count = open_count + 1'b1;
      end
    end

    for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
      count_ok[epoch] = counts_of(epoch_t'(epoch), 1'b1);
      other_ok[epoch] = counts_of(epoch_t'(epoch), 1'b0);
    end
  end

  logic added_ok;
  logic open_ok;
  logic history_ok;

  assign added_ok   = CountW'(added_i) == pending_count;
  assign open_ok    = CountW'(open_i) + CountW'(added_i) == open_count;
  assign history_ok = !armed_i[0] || epoch_hist_i[0] == added_epoch_i;

`ifdef FORMAL
  // The counts are proved for one epoch, free and held, which covers every
  // epoch. A counter moves only with entries of its own epoch, so one epoch
  // is inductive alone, while all sixteen together were stopped undecided.
  // The task that proves the properties takes every epoch's invariants as
  // given.
  epoch_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  always_comb begin
    if (!Given && rst_ni) begin
      watch_held : assume (watch_i == watch_q);
    end
    if (Given && rst_ni) begin
      given_payload_epoch : assume (&epoch_ok);
      given_pending : assume (&pending_ok);
      given_free_push : assume (&push_ok);
      given_look_epoch : assume (&look_ok);
      given_wb_epoch : assume (&wb_ok);
      given_added : assume (added_ok);
      given_other_count : assume (&other_ok);
      given_history : assume (history_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!Given && rst_ni) begin
      inv_payload_epoch : assert (&epoch_ok);
      inv_pending : assert (&pending_ok);
      inv_free_push : assert (&push_ok);
      inv_look_epoch : assert (&look_ok);
      inv_wb_epoch : assert (&wb_ok);
      inv_added : assert (added_ok);
      inv_epoch_count : assert (counts_of(watch_i, 1'b1));
      inv_other_count : assert (counts_of(watch_i, 1'b0));
      inv_open_count : assert (open_ok);
      inv_history : assert (history_ok);
    end
  end
`else
  `THC_ASSERT(inv_payload_epoch, &epoch_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_pending, &pending_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_free_push, &push_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_look_epoch, &look_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_wb_epoch, &wb_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_added, added_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_epoch_count, &count_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_other_count, &other_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_open_count, open_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_history, history_ok, clk_i, rst_ni)
`endif

endmodule
