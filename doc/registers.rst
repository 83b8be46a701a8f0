.. ============================================================================
.. registers.rst : thc_top APB4 register map
.. ============================================================================

7 Registers
===========

The registers sit behind the APB4 port of thc_top, on ``clk_i`` and
``rst_ni``. Addresses are 12-bit byte addresses and all registers are 32 bits
wide. The C register header is generated from the tables of this section.

7.1 Access rules
----------------

The port follows APB4 with the rules below.

========================  ========================================================
Item                      Rule
========================  ========================================================
Wait states               None once the block is out of reset. ``pready_o`` is
                          high in each access phase.
Mapped address            An address is mapped only if it equals an offset in the
                          map of section 7.2, so an address with
                          ``paddr_i[1:0]`` not zero is unmapped.
Unmapped address          ``pslverr_o`` is high in the access phase, a read returns
                          zero and a write changes nothing.
Byte strobes              A write changes only the bytes whose ``pstrb_i`` bit is
                          set, for W1C and W1P fields as well.
Protection                ``pprot_i`` is ignored.
Write to RO               Ignored, without an error response.
Reserved bits             Read as zero, writes ignored.
During reset              ``pready_o`` is low while ``rst_ni`` is low and for
                          two cycles after it rises (section 5.10). An access
                          started in that time waits and completes in the first
                          cycle after the reset ends.
Outside an access phase   ``pready_o`` and ``pslverr_o`` are low and
                          ``prdata_o`` is zero in every cycle that is not an
                          access phase, the setup phase included.
                          ``prdata_o`` is also zero in the access phase of a
                          write.
========================  ========================================================

The access types used in the field tables are listed below.

======  ======================================================================
Type    Meaning
======  ======================================================================
RO      Read only. Writes are ignored.
RW      Read and write.
W1C     Read, and a write of 1 clears the bit. A hardware set in the same cycle
        wins over the clear.
W1P     Write 1 to start an action. Reads as zero.
======  ======================================================================

Configuration registers may be written at any time. A new value applies to
detector windows, check runs, timers and consecutive counts that start after
the write. Software must not write zero to DET_WINDOW, CHECK_LEN, SNP_TIMEOUT,
ACK_TIMEOUT, REPLAY_LIMIT, UNDEC_LIMIT, PEER_LOST_TIME or RECOVERY_TIMEOUT,
and the block is verified only with non-zero values in them.

7.2 Map
-------

The map below lists all registers. Plane p registers sit at
``0x100 + 0x40*p``, so the plane 1 block repeats the plane 0 block at
``0x140``.

======  =====================  ======  ==========  ==================================
Offset  Name                   Access  Reset       Contents
======  =====================  ======  ==========  ==================================
0x000   ID                     RO      0x54484343  Block identification
0x004   VERSION                RO      0x00000100  Version and build
0x010   CTRL                   RW/W1P  0x00000003  Plane enables, retrain requests
0x014   LANE_EN0               RW      0x0003FFFF  Plane 0 lane enables
0x018   LANE_EN1               RW      0x0003FFFF  Plane 1 lane enables
0x020   DET_WINDOW             RW      0x00001000  Detector window
0x024   DET_THRESHOLD          RW      0x00000004  Detector threshold
0x028   CHECK_LEN              RW      0x00000800  Isolation check length
0x02C   SNP_TIMEOUT            RW      0x00004000  Snoop timeout
0x030   ACK_TIMEOUT            RW      0x00000200  Link ack timeout
0x034   REPLAY_LIMIT           RW      0x00000008  Link-down replay limit
0x038   UNDEC_LIMIT            RW      0x00000040  Link-down undecodable run
0x03C   PEER_LOST_TIME         RW      0x00040000  Peer-lost time
0x040   RECOVERY_TIMEOUT       RW      0x00010000  Failover recovery bound
0x080   STATUS                 RO      0x00000020  Block status
0x090   ERR_LOG                RO/W1C  0x00000000  First-error log
0x094   ERR_CTX                RO      0x00000000  First-error context
0x0A0   INT_STATUS             W1C     0x00000000  Interrupt status
0x0A4   INT_ENABLE             RW      0x00000000  Interrupt enable
0x100   P0_STATUS              RO      0x0000FF00  Plane 0 status
0x104   P0_LANE_MAP            RO      0x00000000  Plane 0 lane maps
0x108   P0_LOCK_FAIL           RO      0x00000000  Plane 0 training lane failures
0x110   P0_TX_FLITS            RO      0x00000000  Plane 0 new flits sent
0x114   P0_RX_FLITS            RO      0x00000000  Plane 0 flits delivered
0x118   P0_REPLAYS             RO      0x00000000  Plane 0 replays
0x11C   P0_NAKS                RO      0x00000000  Plane 0 NAKs sent
0x120   P0_CORRECTED           RO      0x00000000  Plane 0 corrected flips
0x124   P0_SNP_RETRIES         RO      0x00000000  Plane 0 snoop retries
0x128   P0_STALE_RSP           RO      0x00000000  Plane 0 stale snoop responses
0x140   P1_STATUS              RO      0x0000FF00  Plane 1 status
0x144   P1_LANE_MAP            RO      0x00000000  Plane 1 lane maps
0x148   P1_LOCK_FAIL           RO      0x00000000  Plane 1 training lane failures
0x150   P1_TX_FLITS            RO      0x00000000  Plane 1 new flits sent
0x154   P1_RX_FLITS            RO      0x00000000  Plane 1 flits delivered
0x158   P1_REPLAYS             RO      0x00000000  Plane 1 replays
0x15C   P1_NAKS                RO      0x00000000  Plane 1 NAKs sent
0x160   P1_CORRECTED           RO      0x00000000  Plane 1 corrected flips
0x164   P1_SNP_RETRIES         RO      0x00000000  Plane 1 snoop retries
0x168   P1_STALE_RSP           RO      0x00000000  Plane 1 stale snoop responses
======  =====================  ======  ==========  ==================================

All other offsets, including the gaps in the map, are unmapped.

7.3 Identification
------------------

ID holds the ASCII characters "THCC" (0x54484343). VERSION has the fields
below. It reads 0x00000100 in the full build and 0x00010100 in the reduced
build.

=======  =========  ======  =====  ===================================================
Bits     Field      Access  Reset  Description
=======  =========  ======  =====  ===================================================
7:0      MINOR      RO      0x00   Minor version
15:8     MAJOR      RO      0x01   Major version
16       REDUCED    RO      build  1 in the reduced build (64 out_trk, 32 in_trk
                                   entries, 8 snoop entries, 32 snoop IDs)
31:17    --         RO      0      Reserved
=======  =========  ======  =====  ===================================================

7.4 Control
-----------

CTRL has the fields below.

=======  ==========  ======  =====  ===================================================
Bits     Field       Access  Reset  Description
=======  ==========  ======  =====  ===================================================
1:0      PLANE_EN    RW      0x3    Bit p enables plane p. A disabled plane drives
                                    zero on every lane of ``phy_tx_o[p]``, ignores
                                    ``phy_rx_i[p]`` and is down. Clearing the bit of
                                    an up plane takes the plane down (section 5.2).
3:2      --          RO      0      Reserved
5:4      RETRAIN     W1P     0      Bit 4+p drops plane p and retrains it, if the
                                    plane is enabled
31:6     --          RO      0      Reserved
=======  ==========  ======  =====  ===================================================

RETRAIN acts only on a plane that stays enabled after the write. A write
that clears PLANE_EN bit p and sets RETRAIN bit 4+p takes plane p down and
keeps it down, as the clear alone does, and plane p drives zero until it is
enabled again. RETRAIN of an enabled plane that is already training leaves
it training (Pp_STATUS.TRAINING stays set), and neither case logs an error.

LANE_EN0 and LANE_EN1 have the fields below.

=======  ==========  ======  =======  =================================================
Bits     Field       Access  Reset    Description
=======  ==========  ======  =======  =================================================
17:0     LANE_EN     RW      0x3FFFF  Bit l enables physical lane l. A disabled lane
                                      drives zero, its received bits are taken as
                                      zero, and it fails block lock at training
                                      (section 5.3). Software changes the register
                                      only while the plane is disabled.
31:18    --          RO      0        Reserved
=======  ==========  ======  =======  =================================================

7.5 Configuration
-----------------

The configuration registers below each hold one field in their low bits. The
remaining bits are reserved. All values are in cycles of ``clk_i`` unless the
unit says otherwise.

=================  ======  =======  ======  ==================================================
Register           Bits    Field    Reset   Description
=================  ======  =======  ======  ==================================================
DET_WINDOW         15:0    WINDOW   4096    Detector window, in flits received
DET_THRESHOLD      7:0     THRESH   4       Detector count at or above which a lane is a
                                            suspect at the end of a window
CHECK_LEN          15:0    LENGTH   2048    Check-pattern run on an isolated lane, in flits
SNP_TIMEOUT        19:0    CYCLES   16384   Snoop timeout before a retry
ACK_TIMEOUT        15:0    CYCLES   512     Ack timeout with flits outstanding
REPLAY_LIMIT       7:0     COUNT    8       Consecutive replays without a delivered flit
                                            that take the plane down
UNDEC_LIMIT        7:0     COUNT    64      Consecutive undecodable flits that take the
                                            plane down
PEER_LOST_TIME     31:0    CYCLES   262144  Time with both planes down before peer lost
RECOVERY_TIMEOUT   23:0    CYCLES   65536   Time after a failover handoff by which every
                                            entry of the old epoch must close
=================  ======  =======  ======  ==================================================

7.6 Status
----------

STATUS has the fields below.

=======  ============  ======  =====  ==================================================
Bits     Field         Access  Reset  Description
=======  ============  ======  =====  ==================================================
1:0      PLANE_UP      RO      0      Bit p is plane p up, as in Pp_STATUS.UP
3:2      --            RO      0      Reserved
5:4      STREAM_PLANE  RO      0b10   Bit 4+s is the plane that carries stream s
7:6      --            RO      0      Reserved
11:8     EPOCH         RO      0      Current epoch
13:12    PEER_STATE    RO      0      0: no report from the peer since reset.
                                      1: the peer last reported empty.
                                      2: the peer last reported kept.
                                      3: peer lost, until a plane links again.
15:14    --            RO      0      Reserved
16       STATE_KEPT    RO      0      This side holds transaction state (kept)
17       CLEANUP       RO      0      Peer-lost cleanup in progress
18       RECOVERING    RO      0      Failover or restore recovery in progress
31:19    --            RO      0      Reserved
=======  ============  ======  =====  ==================================================

P0_STATUS and P1_STATUS have the fields below.

=======  ============  ======  =====  ==================================================
Bits     Field         Access  Reset  Description
=======  ============  ======  =====  ==================================================
0        UP            RO      0      Plane up
1        TRAINING      RO      0      Plane enabled and training
2        PEER_VALID    RO      0      Training blocks from the peer are received
3        REVERSED      RO      0      The peer lanes arrive in reversed order
4        IDLE          RO      0      No transmitted flit is unacknowledged
5        HALF_RX       RO      0      Receive direction in half width
6        HALF_TX       RO      0      Transmit direction in half width
7        --            RO      0      Reserved
15:8     LAST_GOOD     RO      0xFF   Last in-order sequence number delivered
31:16    --            RO      0      Reserved
=======  ============  ======  =====  ==================================================

LAST_GOOD resets to 0xFF because the first sequenced flit after reset carries
sequence number 0.

P0_LANE_MAP and P1_LANE_MAP hold the two current lane maps of the plane in the
lane-map format of section 4.6.

=======  ============  ======  =====  ==================================================
Bits     Field         Access  Reset  Description
=======  ============  ======  =====  ==================================================
11:0     RX_MAP        RO      0      Receive lane map of this side
15:12    --            RO      0      Reserved
27:16    TX_MAP        RO      0      Transmit lane map (the peer receive map)
31:28    --            RO      0      Reserved
=======  ============  ======  =====  ==================================================

P0_LOCK_FAIL and P1_LOCK_FAIL have the fields below.

=======  ============  ======  =====  ==================================================
Bits     Field         Access  Reset  Description
=======  ============  ======  =====  ==================================================
17:0     FAILED        RO      0      Bit l is set for each physical lane l that failed
                                      block lock or the lane order in the last training
                                      of the plane, disabled lanes included
31:18    --            RO      0      Reserved
=======  ============  ======  =====  ==================================================

7.7 Error log and interrupts
----------------------------

The first-error log captures the first error of section 6 while ERR_LOG.VALID
is clear and holds it until software writes 1 to VALID. That write clears
ERR_LOG and ERR_CTX to zero. If errors of several codes occur in the same cycle
the lowest code is captured, and an error in the same cycle as the clearing
write is captured. ERR_LOG has the fields below.

=======  ======  ======  =====  ==================================================
Bits     Field   Access  Reset  Description
=======  ======  ======  =====  ==================================================
0        VALID   W1C     0      A first error is held. Write 1 to clear the log.
1        MORE    RO      0      A further error occurred while VALID was set, or
                                together with the captured one
7:2      --      RO      0      Reserved
12:8     CODE    RO      0      Error code (err_code_e)
15:13    --      RO      0      Reserved
16       PLANE   RO      0      Plane of the error, 0 where section 6 gives none
19:17    --      RO      0      Reserved
20       STREAM  RO      0      Stream of the error, 0 where section 6 gives none
23:21    --      RO      0      Reserved
28:24    MTYPE   RO      0      Message type (msg_type_e) of a link message, or the
                                fab_op_e value of a die message, 0 where section 6
                                gives none
31:29    --      RO      0      Reserved
=======  ======  ======  =====  ==================================================

ERR_CTX holds a 32-bit context whose layout depends on the code, as given in
the error table of section 6.

INT_STATUS (W1C) and INT_ENABLE (RW) share the bit layout below, and both
reset to zero. A status bit is set by its event whether or not it is
enabled. ``irq_o`` is high while any bit is set
in both registers. A write that changes INT_STATUS or INT_ENABLE changes
``irq_o`` from the first cycle after its access phase. A die message with
a bad opcode raises an enabled ERR_BAD_OPCODE on ``irq_o`` in the second
cycle after the cycle in which the message is on its d2b port.

=======  ================  ==============================================
Bits     Field             Event
=======  ================  ==============================================
0        --                Reserved
13:1     ERR               Bit n: an error with code n (err_code_e) occurred
15:14    --                Reserved
16       PLANE0_UP         Plane 0 came up
17       PLANE1_UP         Plane 1 came up
18       RECOVERY_DONE     A failover or restore recovery completed
31:19    --                Reserved
=======  ================  ==============================================

7.8 Counters
------------

Each counter is 32 bits, counts modulo 2^32, resets to zero and is cleared
only by reset. Every event adds one, also when several events of one
counter fall in the same cycle (two snoop retries of both streams on one
plane, for example). A read returns the count as it stands in its access
phase. At the ports, a flit that leaves on ``phy_tx_o`` in cycle c is
included in TX_FLITS by every read whose access phase is in cycle c - 4 or
later, and a flit that arrives on ``phy_rx_i`` in cycle c and is delivered
in order is included in RX_FLITS by every read whose access phase is in
cycle c + 14 or later. The second figure holds for a plane in full width
with no skew between its lanes. The plane counters count the events below.

==============  ========================================================================
Counter         Event counted on plane p
==============  ========================================================================
TX_FLITS        A sequenced flit is sent on plane p for the first time. Replays and
                idle flits are not counted.
RX_FLITS        A flit is delivered in order on plane p. A tunneled flit counts on
                the plane that carries it.
REPLAYS         A go-back-N replay starts on plane p (after a NAK or an ack timeout).
NAKS            A NAK is sent on plane p.
CORRECTED       A flit received on plane p had one flipped bit corrected.
SNP_RETRIES     A snoop timed out and its retry was sent, counted on the plane that
                carries the snoop stream when the retry is sent.
STALE_RSP       A snoop response delivered on plane p was dropped as stale
                (ERR_STALE_EPOCH).
==============  ========================================================================
