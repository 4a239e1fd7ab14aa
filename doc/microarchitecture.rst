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
set and generates each limb's twiddle table with its own multipliers while earlier limbs run.

A table word holds the twiddles of one lane row, and the tables of successive limbs follow each other in a
ring of table words. A limb's table holds the column words of the column pass, then one part per row tile
with that tile's slice of every level of the row pass, in the order in which the row pass reads them. The
inverse transform, whose row pass comes first, puts its column words last. A level whose slice is shorter
than a word takes a whole word in every tile, so a table is slightly longer than the N / lanes words it
holds (1,044 words at N = 2^16 in the W64 full build). The factory takes a ring word as it issues each table
word and frees the words of a row tile once the last butterfly of that tile has been issued. A forward table
frees its column words with its first row tile, an inverse one when the transform releases the limb. The
first tile of the next group runs before the second pass that frees the largest table, so the ring holds
the largest table and the words that such a first tile needs, rounded up to whole 128-word macros. The ring
sizes are given in the following table.

============== ============ =============== ================
Build          Ring words   Largest table   Previous ring
============== ============ =============== ================
W64 full       1,152        1,044           2,048
W32 full       640          522             1,024
W64 layout     640          512             1,024
W32 layout     640          512             1,024
============== ============ =============== ================

The table is split into slices of 256 bits, four 64-bit macros across. Each slice has its own registers for
the read and write address and enable, so no address or enable net of the table drives more than one slice
of macro pins (36 in the W64 full build). The transform core holds the next operation in a second register
and sums its table address there, so the read registers load as that operation moves up to issue and the
read costs no cycle of its own. An operation that waits for its operands or twiddles is read again in every
cycle until it issues, and its address is loaded again each time, because the base of its limb table may be
set only after the operation was generated. A table word becomes readable one cycle after its write.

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
