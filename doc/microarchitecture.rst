===============================
Redpoll-FHE microarchitecture
===============================

.. sectnum::

Block structure
===============

The engine is one clock domain. The command unit ``rp_cmd`` fetches descriptors through the DMA, checks them
against its handle table, orders them in its scoreboard, and expands each command into limb-level
micro-operations. The micro-operations enter one in-order queue per unit. Units read and write their operands
in the scratchpad ``rp_spad`` and report one completion event per micro-operation, so they are coupled only
through scratchpad rows and events.

.. code-block:: text

              csr (AXI4-Lite)             ct (AXI4, 512)         key (AXI4, 512)
                    |                          |                      |
                 rp_csr --- ring, sets ---> rp_cmd --- micro-ops ---> rp_dma (two port engines)
                    | constant broadcast       |  descriptors, records    |  parameter-set tables
                    v                          v                          v
       rp_lane  <-- rp_lane_ctrl <-- lane micro-ops              rp_spad (7 requesters, SECDED)
         ^ operands    |          \                                ^      ^      ^
         +------- rp_ntt, rp_twf   rp_ew --------------------------+      |      |
                       +--------------------------------------------------+  rp_dma ports

The units of this release are listed in the following table.

============== ===================================================================================
Unit           Role
============== ===================================================================================
rp_csr         AXI4-Lite registers, interrupts, counters, parameter-set directory, basis sequencing
rp_cmd         prefetch, checks, handle table, scoreboard, expansion, contexts, retirement
rp_dma         two AXI4 manager engines: limb loads and stores, descriptor and table reads, records
rp_spad        banks with SECDED, one row access per cycle, priority arbitration
rp_lane        Montgomery lanes and the per-set prime constants
rp_lane_ctrl   lane queue dispatch between the transform engine and the element-wise sequencer
rp_ew          element-wise sequencer (add, sub, mul, mac, fused multiply-subtract)
rp_ntt         two-pass negacyclic transform engine
rp_twf         twiddle factory
============== ===================================================================================

Micro-operations
================

A micro-operation carries a header (context, skip, wait unit and wait count) and a unit-specific payload
(``rp_pkg``). The handshake is valid and ready. Units take micro-operations in order. ``skip`` marks a
poisoned context: the unit does no work and still signals its completion event. The wait fields are handled in
``rp_cmd``, which offers the head of a queue to its unit only when the context's event counter of the named
unit has reached the count. A micro-operation may wait only on events of micro-operations emitted before it,
and the queues are in order, so no cycle of waits can form.

Every unit reports errors as ``rp_err_t`` (context, code). ``rp_cmd`` marks the context and sets ``skip`` on its
later micro-operations, and the command retires once every emitted micro-operation has reported completion.

Scratchpad
==========

A bank word is 128 data bits stored as two (72,64) SECDED codewords. A row is one word in every bank and holds
2 x lanes coefficients. Every access touches every bank once, each bank at its own row address, so one access
is granted per cycle. The transform engine has priority; the other requesters are served round-robin, and a
requester that has waited 8 cycles is served before the transform engine. Read data returns a fixed
4 cycles after the grant.

Coefficient n of a limb is in word p = n / E (E coefficients per word). With N = N1 x N2,
N2 = max(2^ceil(log2 N / 2), 2 x lanes) and W2 = N2 / E, word p is placed in bank
(p mod B) xor (floor(p / W2) mod B), at row limb_row + floor(p / B). The xor skew makes every sweep row, every
pass-1 column group and every pass-2 row group touch each bank once. For small N the split is unbalanced (for
example N1 = 8 and N2 = 128 at N = 2^10 in the W64 full build), which keeps W2 at least B.

Lanes and transforms
====================

Each lane computes one Montgomery operation per cycle for any odd prime of the build's range, built from
16 x 16 partial products with carry-save sums, and returns canonical results a fixed 16 cycles later. A product
of two data operands is corrected by R^2 mod q inside the pipeline. The butterfly modes are the Cooley-Tukey
butterfly with a twiddle in Montgomery form and the Gentleman-Sande butterfly with the factor 1/2 folded into
the sum and into the twiddle.

The transform of a limb runs in two passes over the scratchpad. Pass 1 reads column groups, runs the first
log2 N1 stages from local buffers and writes the destination. Pass 2 reads row groups of the destination and
runs the remaining stages. The twiddle factory keeps log2 N seeds per prime and direction for every resident
set and generates each pass's twiddles with its own multipliers while the previous limb runs.

The transform engine moves its tiles through one in-order stream of scratchpad requests, and it holds back the
load of a tile that reads rows an earlier tile has not yet stored. The scoreboard relies on this to issue a
transform while the transforms that it conflicts with are still in flight, so that its limbs queue behind
theirs and the pipeline does not drain between them. Every other conflicting pair still waits for the earlier
command to retire. A transform whose source is written by a transform in flight may pass only when it is in
place and that transform is the only such writer. Its source's poison bits are then not checked, and its
context takes over the writer's outcome instead. A failure of the writer marks the context, which skips its
remaining micro-operations and retires POISONED, as it would have done after waiting. Rows it wrote before the
failure belong to its own destination, which is poisoned.

DMA
===

Each port engine keeps up to 32 reads of 16 beats outstanding and reserves buffer space for every beat before it
issues a read, so read data is never stalled. A limb is moved as whole scratchpad rows, with the sweep
permutation applied on the way in and out. Bursts are split at 4 KiB boundaries. After an error response the
rest of that micro-operation's read data is discarded, and a store whose scratchpad read was uncorrectable
writes its remaining beats with all strobes low.

Basis conversion array
======================

Organisation
------------

The basis conversion array ``rp_bconv`` takes one pass at a time from ``rp_scale`` and converts every
coefficient of one polynomial from src_count source limbs to dst_count target limbs. It works on one
scratchpad row at a time, called a block, and it never permutes coefficients, because row r of every limb at
one N holds the same coefficient indices in the same bank positions. The array has one column per lane.
Column c takes coefficients c and c + lanes of every row, one after the other through the same multipliers.

The parts of one column are listed in the following table. Every multiplier is built from 16 x 16 partial
products and carry-save trees, and every carry-propagate add longer than 64 bits is split over stages.

==================== ======================================== ===================================================
Part                 Size                                     Use
==================== ======================================== ===================================================
y multiplier         W x W Montgomery (``rp_mont``)           y_a = [x_a ymul_a R^-1] mod s_a, made canonical
estimate multiplier  W x 128, signed for BMODE_TQ             the terms of U or V, summed per coefficient
MAC multiplier       W x W into a carry-save sum              the target sum, one term per cycle
side multiplier      16 x W                                   v corr_b of BMODE_EXT, the start of each target sum
reducer              two Montgomery reductions                canonical out_b, negated for BMODE_LIFT when v = 1
==================== ======================================== ===================================================

Shared control words move through two stage pipelines beside the columns, one for the read side (front) and
one for the terms (back), and carry the constants that the columns use at each stage. y values are kept in a
y buffer RAM of four entries per limb (two buffers, two coefficients per column). The v of each coefficient
is kept in registers of the column, also per buffer. Up to four blocks are in flight, each with its own
descriptor, and the low bit of the block number selects the buffer.

Pipeline
--------

The front reads the src_count source rows of a block, and for BMODE_TQ then the dst_count aux rows. A read is
never chosen in the cycle in which another read is granted, so read data arrives at most every other cycle
and both coefficients of a column pass through one multiplier. The source constants are requested one cycle
after the grant. Row data and constants are registered when they arrive, and the two coefficients of a column
enter the front pipeline on the next two cycles. The y value is written to the y buffer 8 cycles later. The
estimate terms are summed per coefficient in carry-save form, and after the last source the sum is rounded
and v is written. A block becomes available to the terms when its last v is written (its last y for
BMODE_LIFT).

The term sequencer runs a block target by target. Within a target it issues the terms in order, each term
for the two coefficients of every column on two consecutive cycles. It requests the target constants at the
first term and one MAC constant per source and target. Terms never wait inside a target. Before the first
term of a target the sequencer waits for a free row of the 16-row result buffer, which is written by the
reducers and emptied by the scratchpad writes. Writes have priority over reads. A block may claim its buffer
once the block that used the buffer before has been released, or has at most 10 term cycles left, because
the first write of the new block cannot come earlier than 13 cycles after its claim.

The terms of each mode are given in the following table.

=========== =============================================================== ===============================
Mode        Terms of one target, each on two cycles                         Term cycles per block
=========== =============================================================== ===============================
BMODE_EXT   y_a mac(a, b) for every source; v corr_b enters by the side     2 src_count dst_count
            multiplier
BMODE_LIFT  z mac(0, b); the reducer negates the result when v = 1          2 dst_count
BMODE_TQ    x_a mac(a, b) for every source, x'_b aux_b, then |v| times      2 (src_count + 3) dst_count
            corr_b (or p_b - corr_b when v < 0) as a low word and a high
            part one word up
=========== =============================================================== ===============================

Each constant channel serves its requests of a pass in the order of passes: the source channel src_count
requests per block, the target channel dst_count and the MAC channel src_count dst_count. ``rp_scale`` can
count them to follow passes that overlap. A pass completes when its last row write has been granted, and one
ERR_ECC is reported per pass at its first uncorrectable read.

Widths and latencies
--------------------

The widths and latencies are given in the following table. The target sum holds every sum of the three
modes for primes of the specification's range, and the estimate sum holds 64 terms of up to 63 + W bits. The
testbench checks both against exact shadow sums in its assertions.

=========================================== ================ ================
Quantity                                    W64              W32
=========================================== ================ ================
Target sum, carry-save                      134 bit          70 bit
Estimate product                            193 bit          161 bit
Estimate sum U or V, carry-save             136 bit          104 bit
v, signed                                   72 bit           40 bit
Row data to v written                       19 cycles        17 cycles
Term issue to result row                    20 cycles        17 cycles
Result buffer                               16 rows          16 rows
=========================================== ================ ================

Cycles per pass
---------------

The cycles from the hand-over of a pass to its done pulse, with every scratchpad request granted at once, are
given in the following table for N = 2^12, each beside the term cycles of the pass. A row of 2 x lanes
coefficients is one block, so a pass has 32 blocks in W64 full, 16 in W32 full and 256 in the layout builds.
The figures are measured by ``test_cycles_per_pass``, through ``make perf-bconv-w64`` and
``make perf-bconv-w32`` for the full-size builds and through ``make test-bconv-w64_layout`` and
``make test-bconv-w32_layout`` for the layout builds.

=================== ================ ================ ================ ================
Pass                W64 full         W32 full         W64 layout       W32 layout
=================== ================ ================ ================ ================
EXT l = 2, k = 6    829 (768)        430 (384)        6,280 (6,144)    6,190 (6,144)
EXT l = 6, k = 2    867 (768)        438 (384)        6,542 (6,144)    6,198 (6,144)
LIFT k = 7          497 (448)        260 (224)        3,708 (3,584)    3,620 (3,584)
TQ l = 4, k = 2     955 (896)        502 (448)        7,227 (7,168)    7,222 (7,168)
=================== ================ ================ ================ ================

About 40 to 60 cycles of each pass fill and drain the pipelines. The remainder of the gap at l = 6, k = 2 comes
from the front: a block of six reads takes 12 cycles plus the latency to its last v, more than the 24 term
cycles of the block before it minus the claim window, so the terms wait one or two cycles per block.
