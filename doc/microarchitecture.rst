===============================
Redpoll-FHE microarchitecture
===============================

.. sectnum::

Block structure
===============

The engine is one clock domain. The command unit ``rp_cmd`` fetches descriptors through the DMA, checks them
against its handle table, orders them in its scoreboard, and expands each command into limb-level
micro-operations. The micro-operations enter one in-order queue per unit, and two for the lanes (section
`Lane queues`_). Units read and write their operands in the scratchpad ``rp_spad`` and report one completion
event per micro-operation, so they are coupled only through scratchpad rows and events.

.. code-block:: text

              csr (AXI4-Lite)             ct (AXI4, 512)         key (AXI4, 512)
                    |                          |                      |
                 rp_csr --- ring, sets ---> rp_cmd --- micro-ops ---> rp_dma (two port engines)
                    | constant broadcast       |  descriptors, records    |  parameter-set tables
                    v                          v                          v
       rp_lane  <-- rp_lane_ctrl <-- lane micro-ops              rp_spad (8 requesters, SECDED)
         ^ operands    |          \                                ^      ^      ^      ^
         +------- rp_ntt, rp_twf   rp_ew --------------------------+      |      |      +-- rp_link (tile ring)
                       +--------------------------------------------------+  rp_dma ports

The units of this release are listed in the following table.

============== ===================================================================================
Unit           Role
============== ===================================================================================
rp_csr         AXI4-Lite registers, interrupts, counters, parameter-set directory, basis sequencing
rp_cmd         prefetch, checks, handle table, scoreboard, expansion and conversion programs, contexts,
               retirement
rp_dma         two AXI4 manager engines: limb loads and stores, descriptor and table reads, records
rp_spad        banks with SECDED, one row access per cycle, priority arbitration
rp_lane        Montgomery lanes and the per-set prime constants
rp_lane_ctrl   choice between the two lane queues, dispatch to the transform engine or the element-wise
               sequencer
rp_ew          element-wise sequencer (add, sub, mul, mac, fused multiply-subtract)
rp_ntt         two-pass negacyclic transform engine
rp_twf         twiddle factory
rp_link        tile link of partitioned sets: input buffer, forwarding, READY counts, receive contexts,
               sends (section `Tile link unit`_)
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
later micro-operations. The context frees once every emitted micro-operation has reported completion, and the
command then retires in ring order.

Command unit
============

Decode
------

``rp_cmd_decode`` holds one descriptor and reads the handle table for src_a, src_b and dst. Stage A sizes every
operand and the regions a command would create, stage A2 adds the polynomial offsets, a row stage compares the
row ranges of the REGION and OVERLAP checks, and stage B runs the checks in the order of the specification and
builds the footprint, the job and the retirement record. The stages recompute every cycle while the command waits,
so a basis that retires in the meantime is seen. A descriptor is offered to the scoreboard in the sixth cycle
after it is taken.

Stage B is split in two modules. ``rp_cmd_check`` runs the checks, and ``rp_cmd_compose`` builds the footprint,
the job, the retirement record and the handle-table update from the same geometry.

Every entry of the handle table holds the extension of its handle (``rp_ext_e``: none, P or A) in place of a P
flag. A load takes it from descriptor bits 61 and 57. Stage A sizes a handle at l, l + k or l + k_a limbs, with
k_a the a_count of the set information, and computes the prime index of the first extension limb (Q for P,
Q + k for A). The transform and element-wise jobs carry that index as ``ext_prime``, and their walker moves to it
after limb l - 1, so the A limbs of a handle are transformed and multiplied with the auxiliary primes.
The int bit (descriptor bit 62) is decoded as a class flag of its own. On any opcode other than modup and
tqscale it fails the command with OPCODE ahead of every class check. The int forms of modup and tqscale run the
checks of the HPS forms with k_a in place of k, and modup int checks e (descriptor word 3, bits 23:16) after
its SHAPE check (EXP).

The handle table (``rp_cmd_handles``) holds one entry per handle, kept in a RAM with one copy per read port,
and the residency and poison bits in registers. The entry of a raised handle, which a hoist creates, is given in
the following table.

============ ===============================================================================================
Field        Raised handle
============ ===============================================================================================
raised       1
set, level   set and level of the hoist's src_a
ext          P, so that one digit has l + k limbs
eval         1
polys        1, so that the one poison bit of the raised handle is bit 0
base         dst_row of the hoist
dnum         descriptor dnum of the hoist, which sizes the region at dnum (l + k) limbs
alpha        written as the hoist frees its context, 0 until then
============ ===============================================================================================

Every other entry has raised, dnum and alpha at 0. The region of a raised handle is summed in stage A2 at
32 bits (``RP_CMD_REGION_W``) and saturated to the 22-bit row ranges, because dnum (l + k) limbs reach
8,355,840 rows at N = 2^16. A saturated end lies above the last row, so the REGION check of the hoist fails
and the range goes no further.

alpha is known only once the hoist's program has checked its key record, after the entry was written at issue.
The program reports it with ``rp_cmd_raised_t`` (context, alpha), ``rp_cmd_retire`` keeps it with the context's
handle update, and it is written into a register array apart from the RAM as the context frees, on any outcome.
An hrot conflicts with the hoist that writes its src_b and issues after that hoist has freed, so it takes alpha
from the register array in its issue cycle rather than from the decode stages, which read the RAM earlier.
The footprint of an hrot reads src_b and the whole region of the raised handle, so several hrot commands on one
raised handle issue together, and a command that writes the handle or any row of its region waits for all of
them.

``rp_cmd_sb`` compares the candidate's footprint with every context in flight and registers the result. It also
registers the compared footprint, with the ranges and handles that are not valid cleared, and issues the candidate
only in a cycle whose footprint equals it. A footprint that changes while the candidate waits is therefore
compared again before it issues, and the footprint stored at issue is always the one that was checked. The
transform bit is left out of the comparison, because the passing of transforms reads it in the issue cycle.

Contexts and retirement
-----------------------

A command holds one of the 16 contexts (``RP_CTX``) from issue until it has finished, that is until every
micro-operation it emitted has completed. Its context and its footprint are then freed, so a later command that
conflicts with it or needs a context can issue at once. A command that has finished waits in the retirement queue
of ``rp_cmd_retire`` for its turn to retire, and records are written strictly in ring order. The context number is
the tag of every micro-operation, completion event and error, and its width (``RP_CTX_W``) and the width of the
in-flight count (``RP_CTX_COUNT_W``) follow from ``RP_CTX`` in ``rp_pkg``.

The fetch window allows at most 16 commands (``RP_CMD_AHEAD``) between fetch and retirement, which is as many as
there are contexts, so contexts are not what limits the commands in flight. Tagging events with the retirement
slot instead would carry a tag of the same four bits through every unit and move the event counters, taints and
footprints from contexts to slots, for the same limit. Only the first eight contexts
(``RP_CONV_CTX``) have the two constant slots per context of the conversion array, whose RAMs are indexed by the
resident set or by such a context (section `Conversion front end and constant stores`_). The scoreboard
therefore allocates as follows:

* a command whose job runs on the conversion array (modup, moddown, rescale, tqscale, ksw, auto) takes the lowest
  free context of the first eight and waits while all of them are busy;
* any other command takes the lowest free context of the upper eight, and the lowest free one of the first eight
  only when all of the upper eight are busy.

Contexts free in any order. The allocation costs two 8-input priority encoders ahead of the issue, and the
scoreboard compares the candidate's footprint with 16 stored footprints in the registered comparison.

A command takes the next queue slot as it issues and gives it back when its record is taken by the completion
write port. The queue has 16 slots, as many as the fetch window, so it never fills up. An assertion of ``rp_cmd``
checks at every issue that a slot is free. The fields of a slot are given in the following table.

================ ========================== =======================================================================
Field            Written                    Use
================ ========================== =======================================================================
record           at issue (RAM, 16 words)   opcode, dst, start cycle, status of a command that does not run
finished         as the context frees       the head slot may retire
error, reason    as the context frees       first unit or key record error, and its INVALID reason
taint            as the context frees       the failed writer of a transform's source
================ ========================== =======================================================================

A complete context frees one cycle after it is picked, and only once its taint is final, which is when the
writer of its source (section `Lanes and transforms`_) has freed. In the cycle it frees, its handle update is
applied to the handle table. The update sets the poison bits of its destination polynomials when the command
failed and clears them when it finished without error and rewrote them whole. The rule for poison is therefore
that a command's outcome reaches the handle table when its context frees, not when it retires. Any command that
issues later reads the handle table after the update, and any command that reads or writes the same handle
conflicts with the writer until then, so every command sees the poison bits of in-order execution. The
retirement proof (``make formal-cmd_retire``) checks that the update is the one of the command's own record for
the outcome it finished with.

A fence issues only when the retirement queue is empty, so every earlier command has retired, and later commands
wait for the fence while it holds its context. STATUS.IDLE and STATUS.DRAINED also require an empty queue. Reset
clears the queue with the contexts.

Expansion
---------

Issued jobs enter one of three job queues, each with a job per context. Loads and stores go to their own queue
and walker (``rp_cmd_walk``), which pushes only to the ciphertext DMA queue. Transforms and element-wise commands
(ntt, intt, add, sub, mul and mac) go to a second queue and walker, which pushes only to the walked lane queue
(section `Lane queues`_). A key switch or a conversion ahead of them therefore never holds them up. Such a
command never issues while a command it conflicts with is in flight, except for a transform that passes the
transforms it conflicts with, and those are in the same queue, so the three queues need no order between them.
The two walked queues and their walkers form ``rp_cmd_walkers``, and each queue keeps only the job fields that
its walker reads.
``rp_cmd_expand`` takes the other jobs in issue order, so that every micro-operation of a command is pushed
before any of the next, except for a basis behind a key switch (section `Key switching program`_). Limb-wise
commands (load, store, transforms, element-wise commands and basis) are walked over polynomials and limbs, one
micro-operation per cycle. Key switching runs in ``rp_cmd_ksw`` (section `Key switching program`_). The four basis
conversions and the int forms of modup and tqscale run in ``rp_cmd_program``, which first multiplies l k (modup,
table words), l k_a (the int forms, table words) or m (m - 1) (rescale, constant row) one multiplier bit per
cycle and then walks a fixed list of steps from the package ``rp_cmd_step_pkg``. Each step emits one kind of
micro-operation for every limb of a polynomial.
A group of one to three steps is repeated for each polynomial, and the conversion programs need at most eight steps.
A rescale by d primes runs its program d times (section `Composite rescale`_).

The steps of each program are listed in the following table, in emission order. c is the polynomial count, l the
level, k the set's P primes, k_a its auxiliary primes, Q its Q primes and m = l - 1 (rescale: l - 1 - t in pass
t, and R = l - d). The last step of a rescale pass is left out in the last pass, where m = R. A step in brackets with the
next one forms a group, which runs for polynomial 0, then polynomial 1, and so on.

=========================== =======================================================================================
Command and domain          Steps (unit, operation, micro-operations per polynomial)
=========================== =======================================================================================
modup, evaluation           csr CSR_CONV (once), bconv NOP (once), lane INTT (l), lane COPY (l), bconv EXT_QP (1),
                            lane NTT (k)
modup, coefficient          csr CSR_CONV (once), bconv NOP (once), lane COPY (l), bconv EXT_QP (1)
moddown, evaluation         lane INTT (k), bconv EXT_PQ (1), [lane NTT (l), lane SMUL (l)]
moddown, coefficient        bconv EXT_PQ (1), lane SMUL (l)
rescale, evaluation         per pass: lane INTT (1), bconv LIFT (1), [lane NTT (m), lane SMUL (R), lane SMUL (m - R)]
rescale, coefficient        per pass: bconv LIFT (1), lane SMUL (R), lane SMUL (m - R)
tqscale, evaluation         lane INTT (Q + k), [bconv TQ (1), bconv EXT_PQ (1)], lane NTT (Q)
tqscale, coefficient        [bconv TQ (1), bconv EXT_PQ (1)]
modup int, evaluation       csr CSR_CONV (once), bconv NOP (once), lane INTT (l), lane COPY (l), bconv ILIFT (1),
                            lane NTT (k_a)
modup int, coefficient      csr CSR_CONV (once), bconv NOP (once), lane COPY (l), bconv ILIFT (1)
tqscale int, evaluation     csr CSR_CONV slot 0 (once), csr CSR_CONV slot 1 (once), bconv NOP (once),
                            [lane INTT (Q), lane INTT (k_a)], [bconv IFLOOR (1), bconv ISK (1)], lane NTT (Q)
tqscale int, coefficient    csr CSR_CONV slot 0 (once), csr CSR_CONV slot 1 (once), bconv NOP (once),
                            [bconv IFLOOR (1), bconv ISK (1)]
=========================== =======================================================================================

Each SMUL reads its multiplier from the parameter-set table (``lookup`` set, ``constant`` holding the word index
TBL_MD_PINV + i for moddown and TBL_RS_QINV + m (m - 1) / 2 + i for rescale, where the second SMUL of a rescale
pass starts at limb R and so at i = R). The csr micro-operation of modup
reads 256 + l k words of the conversion table.

The table reads of the int forms are given in the following table. Every one goes to the table reserve of the
key port, as the read of modup does.

=========================== ====== ============== ====================
Program                     Slot   Address        Words
=========================== ====== ============== ====================
modup int                   0      addr           256 + (k_a + 1) l
tqscale int, fast floor     0      addr           256 + k_a Q
tqscale int, SK             1      addr + 16,384  256 + (Q + 1)(k_a - 1)
=========================== ====== ============== ====================

The INTT of the A limbs in tqscale int is a step of its own because the A primes do not follow the Q primes
(the P primes lie between them). Its prime starts at Q + k, as does that of the NTT of the A limbs in modup int.
The conversion micro-operations of both forms carry the set's a_count, and ILIFT carries e as lift_e. The
scratch rows of each polynomial p are used as in the following table, in limbs from scratch_row, where s is the
polynomial's scratch span (l limbs for modup int, Q + 2 k_a or k_a for tqscale int).

=========================== ========================================================================================
Program and domain          Scratch limbs from scratch_row + p s
=========================== ========================================================================================
modup int, evaluation       0 to l - 1: INTT of the Q limbs, the ILIFT sources
modup int, coefficient      none (the ILIFT reads the source handle)
tqscale int, evaluation     0 to Q + k_a - 1: INTT of the input, Q on the IFLOOR aux rows; Q + k_a to Q + 2 k_a - 1:
                            IFLOOR targets, ISK sources from Q + k_a and its m_sk aux row at Q + 2 k_a - 1
tqscale int, coefficient    0 to k_a - 1: IFLOOR targets, ISK sources from 0 and its m_sk aux row at k_a - 1
=========================== ========================================================================================

Waits
-----

Each context counts the completion events of its micro-operations per unit, and a micro-operation carries at most
one wait on those counts. The waits of the programs are given in the following table for polynomial p. Every wait
names micro-operations pushed earlier by the same command. The NOP of modup holds the first conversion until the
conversion table has been read, because a basis conversion micro-operation has only one wait field.

The lane events of a context complete in the push order of its lane micro-operations (section `Lane queues`_).
The lane controller hands a micro-operation to the element-wise sequencer only when the transform engine is
idle, which is after the last row of every transform dispatched before it has been stored, and the reverse holds
for a transform behind element-wise work. A lane step that reads the result of a transform pushed before it by
the same program therefore needs no wait of its own, and a wait on a lane count covers every lane
micro-operation of the context up to that count.

=========================== ========================= ====================== =============================
Program                     Micro-operation           Waits for              Which of the polynomial's
=========================== ========================= ====================== =============================
modup                       bconv NOP                 csr >= 1               the one
modup, evaluation           bconv EXT_QP              lane >= (p + 1) l      the one
modup, evaluation           lane NTT                  bconv >= p + 2         every one
moddown, evaluation         bconv EXT_PQ              lane >= (p + 1) k      the one
moddown, evaluation         lane NTT                  bconv >= p + 1         the first
moddown, coefficient        lane SMUL                 bconv >= p + 1         the first
rescale, evaluation         bconv LIFT                lane >= L_t + p + 1    the one
rescale, evaluation         lane NTT                  bconv >= B_t + p + 1   the first
rescale, coefficient        bconv LIFT, pass t >= 1   lane >= L_t            the one
rescale, coefficient        first lane SMUL           bconv >= B_t + p + 1   the first
tqscale, evaluation         bconv TQ                  lane >= (p + 1)(Q + k) the one
tqscale                     bconv EXT_PQ              bconv >= 2 p + 1       the one
tqscale, evaluation         lane NTT                  bconv >= 2 p + 2       the first
modup int                   bconv NOP                 csr >= 1               the one
modup int, evaluation       bconv ILIFT               lane >= (p + 1) l      the one
modup int, evaluation       lane NTT                  bconv >= p + 2         every one
tqscale int                 bconv NOP                 csr >= 2               the one
tqscale int, evaluation     bconv IFLOOR              lane >= (p + 1)(Q+k_a) the one
tqscale int                 bconv ISK                 bconv >= 2 p + 2       the one
tqscale int, evaluation     lane NTT                  bconv >= 2 p + 3       the first
=========================== ========================= ====================== =============================

Composite rescale
-----------------

A rescale by d primes is d passes of the single-prime program, and pass t drops limb m = l - 1 - t. The limbs
below the result level R = l - d go to dst, and the limbs R to m - 1, which later passes still drop, go to a drop
area of the scratch region. Each pass reads its operands where the pass before it wrote them, so the first pass
reads the source handle and the later passes read dst and the drop area, each updated in place. The scratch
rows of polynomial p are used as given in the following table, in limbs from scratch_row + p s with s the
polynomial's scratch span.

=================== ========================= ============================== ===========================
Domain              Lift area                 Drop area (limb R + j at)      Span s
=================== ========================= ============================== ===========================
coefficient         0 to m - 1                l - 1 + j                      l + d - 2
evaluation          1 to m (0 holds the INTT  l + j                          l + d - 1
                    of the dropped limb)
=================== ========================= ============================== ===========================

Between passes the program returns to its set-up states. It multiplies m (m - 1) for the constant row of the
new m and forms the row offsets again, which takes about log2 m + 3 cycles. The LIFT of pass t carries level
m + 1, so the conversion front end lifts with q_m into m targets. L_t and B_t are the lane and bconv
micro-operations that the program pushed before pass t, so every wait of a pass counts from its start. In the
coefficient domain the LIFT of a later pass waits for every lane micro-operation of the pass before, because it
reads the drop limb that those wrote and overwrites the lift area that they read. Only the last micro-operation
of the last pass is marked last. The largest composite rescale (c = 3, l = 64, d = 63, evaluation domain)
pushes 3 (2 m + 1) lane micro-operations per pass, 12,285 in all, which is within the 2^14 - 1 events that a
context counts per unit.

Such a program is far longer than the lane queue, so it stalls the expansion while the lanes drain it. The
expander takes a later basis and walks it while a conversion program runs, as it does beside a key switch
(section `Key switching program`_), so a basis on another set does not wait for the program's last push.

Partitioned sets
----------------

On a partitioned set (set information tiles > 1) stage A sizes every operand twice. The checks, the row ranges
of REGION and OVERLAP and the footprint take l' = min(l, largest Q share) Q limbs and the largest P share, so
every tile reaches the same result. The walks take the tile's own limbs L_t, the own Q primes below l and the
own P primes, with rows and images laid out as for L_t limbs. A walk starts at the first own Q prime and moves
to prime Q + first own P prime after its own Q limbs, and a tile with no own limb of the handle emits nothing
and retires the command as usual. modup, moddown, tqscale, ksw, auto, hoist, hrot, the int forms and a load
with extension A fail SHAPE at their SHAPE check.

The fetch tags each descriptor with the XOR of its 32 halves. It numbers the descriptor at its head from the
head index, n = (SEQ_BASE - i_0) + i, where the offset SEQ_BASE - i_0 is taken from RETIRED while
LINK_CTRL.ENABLE is 0 and in its first cycle at 1. A descriptor fetched again after an error therefore keeps its
number. ``rp_cmd_link`` counts issues, which gives the index of the next descriptor to issue, and SEQ_NEXT is the
offset plus that count. With HALT_AT set the fetch requests no descriptor at or beyond HALT_AT, and
``rp_cmd_link`` acts as halted while the distance from the issue count to HALT_AT is zero or negative, so a
HALT_AT written below the issue count also stops issue. A descriptor fetched before HALT_AT was lowered is held
in the fetch buffer or at decode rather than discarded. The host may not rewrite an entry before it retires, so
this gives the same commands as a discard and fetch again, and SEQ_NEXT shows the number of HALT_AT.

A rescale on a partitioned set opens a link context as it issues (``rp_link_open_t``: d exchanges, bit t of
expect_mask where the tile does not hold q_m, failed when a polynomial it reads is poisoned on this tile). The
open is held in a register, a command that opens issues only while the register is free, and a send enters
the UNIT_LINK_TX queue only while no open is held, so rp_link knows the context of every send. The context
counts its d exchange events from the start and frees only after all of them and every send. A command with
a poisoned source runs its program skipped. ERR_POISON retires POISONED, and ERR_LINK retires LINK_ERROR,
both poisoning dst. rp_cmd keeps no link state, so a command that exchanges opens while the link is down or
not enabled, and rp_link ends it.

The program of pass t is the one-tile pass over own primes. The scratch span of each polynomial is
s' = l' + d - 1 + E limbs (E = 1 in the evaluation domain, where limb 0 holds the INTT), with the drop area at
limb E and the lift area after it. Own drop primes from R_f = max(R, first own prime) lie at E + (i - R_f),
at most d - 1 limbs, and the lift area takes at most l' limbs, so both fit in s'. The receive region follows
the c spans, and exchange t of polynomial p is received at base_row + t c R + p R (R rows per limb). The steps
of a pass are given in the following table, m = l - 1 - t, L_m the own primes below m and L_R those below R.
A step of count 0 takes a cycle and pushes nothing.

=================== ================================= =============== ====================================
Step                Micro-operation                   Count           Waits for
=================== ================================= =============== ====================================
INTT (evaluation)   lane INTT of limb m into limb 0   1 on the owner  LINK_TX >= sends before the pass
send                link send of limb m, R packets    1 on the owner  lane >= LP + p + 1 (evaluation),
                                                                      lane >= LP (coefficient, t >= 1)
NOP                 bconv NOP                         1 on a          LINK_RX >= t + 1
                                                      receiver, t>=1
LIFT                bconv LIFT, tgt_first = first     1 with L_m > 0  owner: as one tile; receiver:
                    own Q prime, tgt_count = L_m                      LINK_RX >= t + 1 (t = 0), else
                                                                      lane >= LP
NTT (evaluation)    lane NTT of the lift area         L_m             bconv >= BP + NOP + p + 1
result SMUL         dst limbs                         L_R             as one tile
drop SMUL           drop area limbs                   L_m - L_R       coefficient with L_R = 0:
                                                                      bconv >= BP + NOP + p + 1
=================== ================================= =============== ====================================

LP and BP are the lane and bconv pushes before the pass. The LINK_TX wait keeps the INTT of a later pass
off limb 0 until the send that reads it has left. The receiver's lift reads the receive slot, which no other
step writes. A tile whose own Q primes all lie at or above R has no result SMUL, so in the coefficient domain
its first drop SMUL carries the wait on the lift.

The waits on UNIT_LINK_TX and UNIT_LINK_RX cannot deadlock the ring, because the oldest command C that
exchanges and has not finished on every tile always progresses. Every tile issues C: an older command
finishes by itself, because its micro-operations were pushed ahead of C's and wait only for its own events,
and every older command that exchanges has finished by the choice of C. The open register is freed by rp_link
once its READY queue has room, and the READY queue drains because rp_link injects a READY ahead of data. C's
sends are the oldest in every tile's UNIT_LINK_TX queue and in rp_link's send order. A send of C needs e + 1
READYs from every peer, where e is C's exchange ordinal, and each peer sent the READY of C as it issued it. It
then needs credits, which the ring returns because forwarding goes before injection and an injection needs two
free slots. Exchange t of C is sent once its owner has pushed the send of pass t, which waits only for the
lane work of pass t - 1 on that tile, and that work waits only for exchange t - 1, so by induction on t every
exchange of C arrives and C completes on every tile. The argument fails when one tile never issues C: a fetch
error left without RESUME, CTRL.HALT on one tile, or a descriptor that fails its checks on one tile only
because the rings hold different descriptors (TP28). The peers then wait without a report.

Queues
------

The unit queues form ``rp_cmd_queues``. A full queue stalls the expansion and never deadlocks, because the
head of every queue waits only for micro-operations pushed before it or for exchange events, which arrive by
the argument of section `Partitioned sets`_. The queue depths are given in the following table.

============ ========================================= ===============================================
Queue        Depth                                     Reason
============ ========================================= ===============================================
DMA ct       2^ceil(log2(3 x primes per set)), 256     a load or store of the largest handle
DMA key      4                                         one key stream per key switch
PRNG         4                                         one key stream per key switch
auto         16                                        c l permutations per auto, stalls beyond
lane         2^ceil(log2(6 x primes per set + 3)), 512 a conversion program of the largest handle
walked lane  2^ceil(log2(3 x primes per set)), 256     a limb-wise command of the largest handle
csr          8                                         one per conversion context
bconv        32                                        the key-switching program of the ksw target
                                                       (2 d + 3 (l + k) + 2 = 32)
link send    4                                         the c sends of one rescale pass
============ ========================================= ===============================================

A key-switching program is longer than any queue, so it stalls the expansion while the units drain it.

Lane queues
-----------

Lane micro-operations enter one of two queues according to their source. The conversion and key-switching
programs push into the lane queue, and the walker of transforms and element-wise commands pushes into the
walked lane queue. Every lane micro-operation of one command therefore enters the same queue, in its push order.
Walked micro-operations carry no wait and no table lookup, so the walked lane queue keeps neither the lookup
flag nor the constant, and its head is offered as soon as it arrives. The head of the lane queue is offered once
its wait is met. Each queue samples skip when it first offers its head, as every unit queue does (section
`Micro-operations`_).

``rp_lane_ctrl`` takes each queue through a two-entry buffer of its own, whose head is the candidate of that
queue. A candidate needs the transform engine for NTT and INTT and the element-wise sequencer for every other
operation. The sub-unit that received the last dispatch is the active one, and a candidate for the other
sub-unit is waiting. A wait counter counts the cycles in which a candidate is waiting, and it restarts at each
hand-over and whenever no candidate waits. A candidate with ``lookup`` set is never eligible before its
constant has arrived. A candidate of the lane queue is eligible only while its sub-unit holds fewer than three
micro-operations that were dispatched and have not completed (``PROG_AHEAD``), because the transform engine
accepts up to 16 transforms and a walked transform would otherwise wait behind every program transform already
dispatched. With three or four the ksw target with w = 24 takes 18,962 cycles, as with 16, and with two 22,215
(``make test-ksw-w64-test_ksw_target_w24``). Otherwise a candidate is eligible as follows:

* while the wait counter is below 2,048 cycles (``HANDOVER_WAIT``), when it needs the active sub-unit or both
  sub-units are idle;
* once the counter has reached 2,048, only when it is waiting and both sub-units are idle.

One candidate is dispatched per cycle. When both are eligible, a turn bit picks one, and after each dispatch the
turn passes to the queue that did not dispatch. A candidate that has been offered and not yet taken stays
offered.

When both queues hold work for the same sub-unit, they therefore alternate one micro-operation at a time. When
they need different sub-units, the active one keeps the lanes while a candidate for it is there, so a run of
work costs one hand-over and not one per limb. The lanes change over when the active queue has no eligible
candidate, for example while the head of a key-switching program waits for conversion results, or when the
other candidate has waited 2,048 cycles. The active sub-unit then drains and the waiting candidate goes. A
candidate thus goes within 2,048 cycles, one drain of the active sub-unit and its own lookup. A walked
transform waits behind at most three program transforms in the engine, and a drain of the engine takes the
transforms that it holds, at most three of the lane queue's and 16 in all. The turn bit resets to the lane queue
and the active sub-unit to none.

The sub-units complete in dispatch order, and a hand-over waits until both are idle, so lane completion events
leave ``rp_lane_ctrl`` in dispatch order. The lane events of a context therefore keep the push order of its
micro-operations, while those of different contexts interleave in any order. Two commands whose lane work
interleaves both issued, so they share no handle, row or memory range, except for a transform that passed the
transform writing its source (section `Lanes and transforms`_). Both of those are walked, so they keep their
order in the walked lane queue and in the transform engine.

A skipped micro-operation is dispatched like any other, obeys the same hand-over rule, and its sub-unit only
signals its completion event. HALT stops issue, and both queues drain through the rules above. STATUS.IDLE needs
no context in flight, and a context stays in flight until every micro-operation it emitted has completed, so
IDLE implies that both queues and both buffers are empty. For the same reason a fence, which issues only when
the retirement queue is empty, finds both lane queues empty, and commands behind the fence wait for it as
before. Reset clears both queues, both buffers, the turn bit, the active sub-unit, the wait counter, the counts
of work held by the sub-units and any lookup in flight. No register or counter is added. PERF_LANE_BUSY, PERF_NTT_BUSY and PERF_EW_BUSY count as before.

Key switching program
---------------------

ksw, auto, hoist and hrot run in ``rp_cmd_ksw``, which holds the step sequencer and keeps its loop registers
(counts, digits, groups, limb positions and the ring of hrot) in ``rp_cmd_ksw_loop``. Its set-up part
``rp_cmd_ksw_setup`` reads the 64-byte key record in one beat over the key port and checks it. It counts
d = ceil(l / alpha) and ceil(L / alpha) by adding alpha once per cycle, forms the digit-block stride, the words of
the digit blocks, g (l + k) and d (l + k) one multiplier bit per cycle, and then adds up the scratch region bases,
one adder per register, in twelve cycles. A record check that fails raises an internal error of the context with
its own invalid reason, so the command retires INVALID with that reason, DNUM, LEVEL or WINDOW, and emits nothing.
hoist makes no WINDOW check, and hrot also fails DNUM when the record's alpha differs from that of r. A read error on the record retires MEM_ERROR the same way. In both cases
the context is marked expanded without a micro-operation.

While the key switch runs, in its set-up or in its program, the expander takes a later basis and walks it. The
walker has the pushes to itself while it is busy, and the sequencer resumes when it is idle, so a
command that issues behind a key switch starts within a few cycles and then shares the units with it. A later
conversion or key switch is taken with the last micro-operation of the program. The sequencer can be held for at
most 15 walked commands in a row, because commands retire in ring order and at most 16 commands lie between
issue and retirement.

Every micro-operation still enters its queue in one global push order, and the interleaving keeps the rule that a
micro-operation waits only on completion events of micro-operations pushed before it. Walked micro-operations
carry no wait. Every wait of the key-switching program counts events of its own context, so it names
micro-operations of the program pushed before it, and a later command's micro-operations pushed in between are
neither named by it nor wait on it. The head of every queue therefore waits only on micro-operations pushed
earlier, and no cycle of waits can form. Both commands issued, so they share no handle, row or memory range, and
the order in which their micro-operations run changes no result. The csr micro-operation of a basis starts when
the key-switching work ahead of it in the csr queue is done. The lane work of transforms and element-wise
commands does not pass through the expander (section `Expansion`_).

The scratch regions are given in the following table, in limbs from scratch_row, for level l, k P primes,
l_k = l + k, the descriptor's g and w, and c polynomials. Half h of a region of two halves starts h times its
half size further.

====== ==================== ==========================================================================
Region Offset               Content
====== ==================== ==========================================================================
X      0                    coefficient-domain copy of the last input polynomial (l limbs)
R      l                    raised digits of one group, digit a at R + a l_k, natural limb order
A      l + g l_k             accumulators of both halves (2 l_k)
W      A + 2 l_k             key windows of both halves (2 w)
Z      W + 2 w              coefficient-domain P accumulators of both halves (2 k)
Y      Z + 2 k              auto only: the permuted input polynomials (c l)
====== ==================== ==========================================================================

Input polynomial p is S_p, the polynomial p of src_a for ksw and Y + p l for auto, and x = S_(c-1). The input
counts as evaluation-domain for every auto. With g' = min(g, d), group G holds the digits G g' up to
min(d, (G + 1) g') - 1, g_G of them. Digit j starts at first_j = j alpha and has size_j = min(alpha, l - first_j)
primes. The limb positions b of a group run in stream order: P prime b for b < k (limb l + b), then Q prime
b - k. n counts the limb-digits of both key streams, g_G per position. The steps are listed in the following table
in emission order.

=========================== ======================================================= ===============================
Step                        Micro-operations                                        Waits for
=========================== ======================================================= ===============================
1 streams                   DMA_KEY stream into W, PRNG stream into W + w           nothing
2 auto, evaluation input    AUTO src_a[p][i] to Y[p][i], p < c, i < l               nothing
2 auto, coefficient input   lane NTT src_a[p][i] to X[i], then AUTO X[i] to Y[p][i] NTT: auto >= (p - 1) l + i + 1
                                                                                    for p > 0; AUTO: lane >= its
                                                                                    NTT
3 evaluation input          lane INTT x[i] to X[i], i < l                           auto: auto >= (c - 1) l + i + 1
4a each digit of the group  csr CSR_DIGIT, bconv NOP, bconv BOP_DIGIT               CSR_DIGIT: bconv >= the
                                                                                    BOP_DIGIT two before; NOP: csr >=
                                                                                    this CSR_DIGIT; BOP_DIGIT,
                                                                                    evaluation input: lane >= the
                                                                                    INTT of its last prime
4a' evaluation input        lane COPY x[i] into R[a][i] for the own limbs i of      groups after the first: bconv >=
                            each digit a of the group                               the digit's BOP_DIGIT
4b each position b          per digit a: lane NTT in place of R[a][limb] outside    outside the digit: bconv >= its
                            the digit (for a coefficient input also NTT x[limb]     BOP_DIGIT, and the own NTT too in
                            into R[a][limb] inside it); bconv NOP, bconv NOP,       groups after the first; NOPs:
                            bconv BOP_IP                                            DMA_KEY >= n, PRNG >= n; BOP_IP:
                                                                                    lane >= the position's lane work
4c last group, after        lane INTT A[h][l + i] to Z[h][i], h < 2, i < k, then    INTT: bconv >= BOP_IP of
position min(k+1, l_k-1)    bconv BOP_EXT_PQ of Z[h] into dst[h], h < 2             position k - 1; EXT_PQ h: lane
                                                                                    >= the INTTs of half h
5 evaluation input          lane NTT dst[h][i] in place, h < 2, i < l               i = 0: bconv >= EXT_PQ of h
5 coefficient input         lane INTT A[h][i] in place, h < 2, i < l                bconv >= BOP_IP of Q limb i
6 fused step                lane FMS or SMUL, h < 2, i < l                          bconv >= BOP_IP of Q limb i of
                                                                                    the last group; the first of a
                                                                                    coefficient input: bconv >=
                                                                                    EXT_PQ of h = 1
7 auto, coefficient input   lane INTT dst[h][i] in place, h < 2, i < l              nothing
=========================== ======================================================= ===============================

CSR_DIGIT of digit j reads size_j + T_j + size_j T_j words, T_j = l_k - size_j, at the table address plus
(l - 1) x 65,536 plus j S x 8 bytes, where S = 8 ceil((alpha' + T + alpha' T) / 8), T = L + k - alpha' and
alpha' = min(alpha, L). CSR_DIGIT and BOP_DIGIT of digit j use constant slot j mod 2 of the context, so the
constants of a digit are fetched while the digit before it is converted. BOP_DIGIT takes first_j and size_j,
reads from X + first_j (x + first_j for a coefficient input) and writes R + a l_k. BOP_IP of position b takes the prime of the limb, count g_G, partial in
every group after the first, window w, slot n mod w at the position's first limb-digit, src_row R + limb,
src_step l_k, aux_row W, aux2_row W + w, dst_row A + limb and dst2_row A + l_k + limb. The fused step is FMS,
dst[h][i] = (A[h][i] - dst[h][i]) [P^-1 R]_(q_i) + S_h[i], for h = 0 with c >= 2 and for h = 1 with c = 3, and
SMUL otherwise, with the constant looked up at TBL_MD_PINV + i.

Each key stream counts d l_k completion events for its unit, one per limb-digit, and the expander adds that count
to the context's emitted count of the unit when it pushes the stream. The streams wait on nothing but window
space. Window space comes back as credits from the BOP_IP completions, g_G per BOP_IP, skipped ones included.
The copies of step 4a' are emitted together because the lane controller hands work from the transform engine
to the element-wise sequencer only once the engine is idle, and the reverse. Copies interleaved with the
transforms of each position cost two such hand-overs per Q limb, about 2,400 cycles at the ksw target, where the
program now has three.

The program never deadlocks on the windows for the following reason. A BOP_IP of position b needs the g_G
limb-digits of b, which are the latest n - g_G to n - 1 of the stream, and it waits for exactly those. The
stream may write limb-digit n - 1 once limb-digit n - 1 - w has been consumed. Because w >= g' >= g_G,
n - 1 - w < n - g_G, so every limb-digit that must be consumed first belongs to an earlier position, whose BOP_IP
is ahead in the in-order bconv queue and needs nothing later. A full queue only stalls the expansion, because
every wait names a micro-operation emitted before it by the same command.

``ctx_abort_o`` is high for a context with an error or a failed writer of its source (the skip condition of the
queues), so a stream unit can stop a running stream and return its remaining events.

Hoist program
~~~~~~~~~~~~~

hoist runs the first half of the key-switching program for every digit and writes the raised digits into r in
place of R. In the cycle in which its program values are ready, which is after the record checks, the sequencer
pulses ``raised_o`` (``rp_cmd_raised_t``) with the context and the record's alpha, and the front end keeps alpha
for the handle entry of r. The d digits form a single group, so d is bounded by the level alone and not by the
build's largest group. The constant slots alternate from digit to digit as in ksw, and each CSR_DIGIT waits for the
BOP_DIGIT two digits before it. No key stream, inner product or ModDown is emitted.

The steps are listed in the following table in emission order, with digit j of r at r_j = dst_row + j l_k limbs
and X at scratch_row. A coefficient-domain input has no X and no scratch.

=============================== ======================================================= ===============================
Step                            Micro-operations                                        Waits for
=============================== ======================================================= ===============================
1 evaluation input              lane COPY x[i] into r_j[i] for the own limbs i of every nothing
                                digit j
2 evaluation input              lane INTT x[i] to X[i], i < l                           nothing
3 each digit j                  csr CSR_DIGIT, bconv NOP, bconv BOP_DIGIT into r_j      CSR_DIGIT: bconv >= the
                                                                                        BOP_DIGIT two before; NOP: csr
                                                                                        >= this CSR_DIGIT; BOP_DIGIT,
                                                                                        evaluation input: lane >= l +
                                                                                        first_j + size_j
4 each digit j, each limb m     lane NTT in place of r_j[m] outside the digit (for a    outside the digit: bconv >=
                                coefficient input also NTT x[m] into r_j[m] inside      2 j + 2, its BOP_DIGIT
                                it), limbs in natural order
=============================== ======================================================= ===============================

The copies come first, so the lanes change over from the element-wise sequencer to the transform engine once. The
transforms run digit by digit, so those of digit j overlap the conversions of the digits after it.

Hrot program
~~~~~~~~~~~~

hrot runs the second half of the program with d and alpha of r and reads no digit-constant table. Its scratch
regions are given in the following table, in limbs from scratch_row. They add up to the 2 g + 2 l_k + 2 w + 2 k +
(c - 1) l limbs of the interface, and l more for a coefficient-domain input.

====== ==================== ==========================================================================
Region Offset               Content
====== ==================== ==========================================================================
ring   0                    two halves of g limbs, the permuted raised limbs of one position each
A      2 g                  accumulators of both halves (2 l_k)
W      A + 2 l_k            key windows of both halves (2 w)
Z      W + 2 w              coefficient-domain P accumulators of both halves (2 k)
Y      Z + 2 k              the permuted other polynomials of src_a ((c - 1) l)
X      Y + (c - 1) l        coefficient-domain input: forward transform of one other polynomial (l)
====== ==================== ==========================================================================

Groups, g_G, positions b and the limb-digit count n are as for ksw with g' = min(g, d). P counts the positions of
the whole command, and position P uses ring half P mod 2, member a at ring + (P mod 2) g + a. Counting over the
command rather than over the group keeps the halves alternating across a group boundary when l_k is odd. With
k = 1 nothing is permuted, the other polynomials of src_a are used in place, and the inner product reads r
directly. With k > 1 the other polynomials are permuted into Y. The halves then run in the evaluation domain as
for auto whenever c >= 2, and otherwise in the domain of src_a as for ksw. The steps are listed in the following
table in emission order.

=============================== ======================================================= ===============================
Step                            Micro-operations                                        Waits for
=============================== ======================================================= ===============================
1 streams                       DMA_KEY stream into W, PRNG stream into W + w           nothing
2 k > 1, c >= 2, evaluation     AUTO src_a[p][i] to Y[p][i], p < c - 1, i < l           nothing
2 k > 1, c >= 2, coefficient    lane NTT src_a[p][i] to X[i], then AUTO X[i] to         NTT: auto >= (p - 1) l + i + 1
                                Y[p][i]                                                 for p > 0; AUTO: lane >= its
                                                                                        NTT
3 each position, k > 1          AUTO r_(G g' + a)[limb] to ring half P mod 2, slot a,   bconv >= the BOP_IP of position
                                a < g_G                                                 P - 2, from P = 2 on
4 each position                 bconv NOP, bconv NOP, bconv BOP_IP                      NOPs: DMA_KEY >= n, PRNG >= n;
                                                                                        BOP_IP, k > 1: auto >= the
                                                                                        position's AUTOs
4c, 5, 6                        as for ksw                                              as for ksw
7 k > 1, c >= 2, coefficient    lane INTT dst[h][i] in place, h < 2, i < l              nothing
=============================== ======================================================= ===============================

BOP_IP takes src_row at the ring half and src_step one limb for k > 1, and src_row r_(G g') + limb and src_step
l_k limbs for k = 1. Its other fields are those of ksw. The fused step reads Y without a wait on the auto unit.
Every BOP_IP with k > 1 waits for all the AUTOs emitted before it, which include those of Y, and the auto events of
a context complete in push order, so the wait of the fused step on the BOP_IP of its Q limb covers Y.

hrot cannot deadlock either. The streams wait only on window credits, and the argument of ksw holds for the
BOP_IPs unchanged, because a BOP_IP of hrot needs only its limb-digits and the AUTOs of its own position. The AUTOs
of position P wait for the BOP_IP of position P - 2. That BOP_IP is ahead of them in the bconv queue, the AUTOs it
needs are ahead of them in the auto queue, and its limb-digits need only BOP_IPs of earlier positions, so nothing
that it waits for is pushed after the AUTOs that wait for it. Several hrot commands on one r run one after
another in the expander, so every micro-operation of a later hrot enters each queue behind those of the earlier
one.

The figures at the target shape of the interface (N = 2^12, l = 6, k = 2, dnum 3, g = 3, w = 6, c = 2,
evaluation-domain input, 200 cycles of memory latency, W64 full) are given in the following table, all measured
by ``make test-hoist-w64-test_hoist_target``.

=================================================== =============== ===========
Figure                                              Result          Target
=================================================== =============== ===========
hoist and four hrot, hoist start to last retirement 63,512 cycles   75,878
one hrot alone, start to retirement                 14,752 cycles   15,974
four auto of the same shape, for comparison         77,188 cycles   none
=================================================== =============== ===========

Assertions check that the AUTOs of a ring half wait for exactly the BOP_IP two positions back, that each member
lies inside its half, that hoist pushes no stream, AUTO, BOP_IP or EXT_PQ, that hrot pushes no CSR_DIGIT and no
BOP_DIGIT, and that an hrot reads no digit of r beyond d.

Decomposed key program
~~~~~~~~~~~~~~~~~~~~~~

A ksw or auto whose descriptor has tprimes r' other than 0 runs the program of a decomposed key (interface,
section Key decomposition). Its key groups, sums and conversion blocks are counted in ``rp_cmd_ksw_klss``. The
set-up reads beta, r' and the group-table address from the record and makes the DNUM checks of a decomposed
record before its other checks. It counts kp = ceil(k / beta), kq = ceil(l / beta) and ceil(L / beta) by adding
beta once per cycle beside the digit count, takes every product with r' one multiplier bit per cycle, and forms
the event counts in a second round of eight cycles, so its set-up is about eight cycles longer than that of a
hybrid key. All d digits form one group (the record check needs g >= d and w >= d). The scratch regions are given
in the following table, in limbs from scratch_row.

====== ==================== ==========================================================================
Region Offset               Content
====== ==================== ==========================================================================
X      0                    coefficient-domain copy of the last input polynomial (l limbs)
R      l                    the digits in the T primes, digit a at R + a r' (g r')
AT     R + g r'              T sums, buffer b (key-group parity) and half h at AT + (2 b + h) r' (4 r')
W      AT + 4 r'             one key window of 2 w slots, holding both halves
E      W + 2 w               coefficient-domain sums of both halves over Q_l and P, natural limb order (2 l_k)
Y      E + 2 l_k             auto only: the permuted input polynomials (c l)
====== ==================== ==========================================================================

Key group i counts the P groups first, then the Q groups, and position n = i r' + t is T limb t of group i, with
prime index Q + k + t. The steps are listed in the following table in emission order. Steps 2 and 3 and the last
steps 5 to 7 are those of ksw.

=============================== ======================================================= ===============================
Step                            Micro-operations                                        Waits for
=============================== ======================================================= ===============================
1 stream                        DMA_KEY stream into W: level kq r', key_level           nothing
                                ceil(L / beta) r', p_count kp r', digits and group 2 d,
                                window 2 w, digit_bytes K' N w, 2 d (kp + kq) r'
                                events; no PRNG stream
4a each digit j                 csr CSR_DIGIT (size_j, r' targets), bconv NOP, bconv    CSR_DIGIT: bconv >= the last
                                BOP_EXT from X + first_j (x + first_j for a coefficient conversion that used the slot
                                input) to the r' T primes at R + j r'                   of the read two before; NOP: csr
                                                                                        >= it; BOP_EXT, evaluation input
                                                                                        and every auto: lane >= the INTT
                                                                                        of its last prime
4b each position n              group 0: lane NTT in place of R[a][t], a < d; bconv     NTT: bconv >= BOP_EXT of digit
                                NOP; bconv BOP_IP with pair, prime Q + k + t, count d,  a; NOP: DMA_KEY >= 2 d (n + 1);
                                window 2 w, slot 2 d n mod 2 w, src_row R + t, src_step BOP_IP: group 0, lane >= the
                                r', aux_row W, dst_row AT[i mod 2][0] + t and dst2_row  position's NTTs; t = 0 of group
                                AT[i mod 2][1] + t                                      i >= 2, bconv >= BOP_EXT h = 1
                                                                                        of group i - 2
4c block of group i, after the  lane INTT in place of AT[i mod 2][h][t], h < 2, t < r'; INTT: bconv >= the group's last
positions of group i + 1 (the   csr CSR_DIGIT of the group block (r' sources, n_i       BOP_IP; CSR_DIGIT: as in 4a;
last block after the one        targets); bconv NOP; bconv BOP_EXT h = 0 and h = 1 from NOP: csr >= it; BOP_EXT h = 0:
before)                         AT[i mod 2][h] to the group's primes in E[h]            lane >= the block's INTTs
4d after the block of the last  bconv BOP_EXT_PQ of E[h] + l into dst[h], h < 2         bconv >= BOP_EXT h of that block
P group
5 evaluation input              lane NTT in place of E[h][i], h < 2, i < l, then the    NTT of E[h][i]: bconv >= BOP_EXT
                                NTT of dst as in ksw                                    h of the Q group of limb i
6 fused step                    FMS or SMUL as in ksw, with E in place of A             coefficient input: bconv >=
                                                                                        BOP_EXT h = 1 of the Q group of
                                                                                        limb i; evaluation input: none
=============================== ======================================================= ===============================

Reads c of the command's constant fetches, digit blocks and group blocks together, use slot c mod 2. The block
of group i reads r' + n_i + r' n_i words at the group table plus (l - 1) x 65,536 plus i S' x 8 bytes, where n_i
is the number of the group's primes at level l. The limb-digits of position n are the stream's 2 d n to
2 d (n + 1) - 1, half h of digit a at slot (2 d n + 2 a + h) mod 2 w, and each BOP_IP returns 2 d credits. The
stream may write limb-digit e once limb-digit e - 2 w has been consumed, and w >= d gives e - 2 w < 2 d n for every
limb-digit of position n, so every consumption it needs belongs to an earlier position, whose BOP_IP is ahead in
the in-order bconv queue. Every wait names a micro-operation pushed earlier by the same command, as in ksw.

Buffer b of AT is written again by group i + 2 only after BOP_EXT h = 1 of group i has completed, because the
first BOP_IP of group i + 2 waits for it and the later ones follow it in the bconv queue. The INTTs of a block run
in place after the group's last BOP_IP. R is written by the digit conversions and transformed in place in group
0, and every later group only reads it. Each limb of E is written by one BOP_EXT. The block of group i is emitted
after the positions of group i + 1, so its transforms run on the lanes while the array computes the next
group's inner products.

The hybrid program has one pair of passes with no wait between them: the digit conversion of a group after the
first rewrites R, which the last BOP_IP of the group before still reads. The front end of the array issues the
reads of its blocks in pass order, and a pass writes a block only after reading it, so every read of the earlier
pass comes first. The decomposed program has no such pair.

Assertions check that a decomposed program pushes no PRNG stream, BOP_DIGIT or COPY, that its BOP_IPs and no
others have pair set, that the first BOP_IP of every group from 2 on carries the wait on the BOP_EXT two groups
back, and the block, sum and digit waits against counts of their own.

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
16 x 16 partial products with carry-save sums, and returns canonical results a fixed 12 cycles later
(``RP_LANE_LAT``). A product of two data operands is corrected by R^2 mod q inside the pipeline. The butterfly
modes are the Cooley-Tukey butterfly with a twiddle in Montgomery form and the Gentleman-Sande butterfly with
the factor 1/2 folded into the sum and into the twiddle.

The stages of a lane are given in the following table. Stage N is the logic behind the N-th register of a
request, and the results leave from the twelfth register. Each Montgomery product spans six stages and
leaves its result unregistered after its final add, so the next step starts in the same stage. Each 16 x 16
partial product is a plain multiply, which synthesis maps to a multiplier of its own, and the products of one
multiplication are placed in two rows per digit of the first operand and added by a carry-save tree.

===== =====================================================================================================
Stage Work
===== =====================================================================================================
1     partial products of the first product a b R^-1
3     sums and differences of a and b, reduced mod q
6     final add of the first product, operand select and partial products of the second product
10    offsets of the final adds: the addend minus 0, q and 2q, and plus 0, q and 2q
11    final add of the second product, the two-input final adds and the select of the canonical result
===== =====================================================================================================

The per-set constants are read from RAM in stage 0 and pass along a shared pipeline beside the lanes. A lane
registers each constant one stage before its use.

The transform of a limb runs in two passes over the scratchpad. Pass 1 reads column groups, runs the first
log2 N1 stages from local buffers and writes the destination. Pass 2 reads row groups of the destination and
runs the remaining stages. The twiddle factory keeps log2 N seeds per prime and direction for every resident
set and generates each limb's twiddle table with its own multipliers while earlier limbs run.

A pass is cut into tiles of up to 32 scratchpad rows. Two buffer slots let the previous tile store and the next
one load while a tile computes, and the issue takes the next tile, once it has landed, together with the last
operation of the current one, so the lanes see no gap between tiles. The second pass of a limb reads what its
first pass wrote, so its first tile is loaded only after the last tile of the first pass has been stored. That
turn leaves the lanes idle for about 90 cycles, so the first tile of the next group of independent limbs runs
between the two passes of the previous group. In a pass of 8 tiles or more, that tile is placed there only when
the table words it reads are built, or when fewer than 64 of them are missing as the tile is scheduled.
Otherwise it follows the second pass, because a tile that waits for the factory holds the lanes for longer than
the turn costs. Smaller tables take a few hundred cycles, and the factory catches up before the tile issues, so
a group of fewer tiles is always placed between the passes. Only the last group of a stream, with nothing to
place between its passes, shows the turn in steady state.

The factory builds a table in two steps. The chain job of a limb computes the A entries on a multiplier of its
own and the B vector on the pool. The bulk then multiplies them into table words on the pool, one word per four
cycles in the W64 builds and per two in the W32 builds. The bulk of a limb starts as soon as B is complete and
the A entry of its first word has been written, while the chain computes the rest of A in index order. The
bulk reads each later A entry only after its write, and the chain skips its own read of that RAM in a cycle in
which the bulk reads it. A forward table begins with its column words, which need only the first A entries, so
the first limb of a stream starts to issue about 70 cycles after its micro-operation arrives instead of after
the whole chain (1,024 A entries at N = 2^16 in the W64 full build).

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
command to finish and free its context. A transform whose source is written by a transform in flight may pass only when it is in
place and that transform is the only such writer. Its source's poison bits are then not checked, and its
context takes over the writer's outcome instead. A failure of the writer marks the context, which skips its
remaining micro-operations and retires POISONED, as it would have done after waiting. Rows it wrote before the
failure belong to its own destination, which is poisoned.

DMA
===

Each port engine keeps up to 32 reads of 16 beats outstanding for its own loads and reserves buffer space for
every beat before it issues a read, so read data is never stalled. The key port keeps two more reads for its
table and record clients, whose data goes straight to their own buffers. A limb is moved as whole scratchpad rows, with the sweep
permutation applied on the way in and out. After an error response the
rest of that micro-operation's read data is discarded, and a store whose scratchpad read was uncorrectable
writes its remaining beats with all strobes low.

The reads and write bursts of a limb image are cut at the 1 KiB boundaries of memory, so no burst crosses a
4 KiB page and the page split of ``rp_dma_split`` is kept only as a checked guard on these paths. An image
that starts 64 m bytes past a boundary takes a first burst of 16 - (m mod 16) beats, full bursts after it and
a tail of m mod 16 beats. The buffer chunks stay aligned to the image, so every burst after the first ends one
chunk and starts the next. A read claims the chunk whose first beat it carries, and the tail claims none.
When the next load entry starts where an image ends, the load engine lets the tail run on to the boundary
and claim that entry's first chunk, so the limbs of one polynomial image cost a single read more than their
chunks. Stores are cut limb by limb and never join.

A read is counted against the shares of its port from its grant into the address register until its last beat
on the bus, so the next address goes out two cycles after a last beat at the limit.

Write bursts have a higher limit than reads. A write burst holds its credit from its address to its response,
about 520 cycles at 500 cycles of latency, which is longer than 32 bursts of 16 beats take on the bus. A
completion record is a burst of its own and holds a credit just as long. The eight further credits cover the
records and the short first and last bursts of images that start off a 1 KiB boundary, and back-to-back stores
keep the bus busy.

The load engine drains a chunk buffer row by row in three stages: a buffer read, the buffer output and a
register that holds the permuted row until the scratchpad grants it. RAM read data is valid for one cycle
only, so a row that waits at the buffer output is read again in every cycle it waits. Its buffer slot is
released when the row moves on to the last stage, because a slot released earlier could be refilled by a
new read while the row still needs it.

Load buffer space is counted in beats. A read reserves its beats with its address, and each row gives its
beats back when it moves on to the last stage. A beat of an aligned image is held for about 521 cycles at
500 cycles of latency (``DMA_LATENCY``, ``DMA_SLOT_TRIP``), a few cycles longer than the read's own credit,
which returns with the last beat on the bus. 32 slots then carry at most 512 beats in 521 cycles, and rows
that wait for the scratchpad hold their space longer still. A row of an offset image waits for the next read
to bring its last beats, so where a row is a whole chunk (the full-size builds) its beats are held up to 15
cycles longer. A slot can be claimed again once the rows of its first beats are out, while the last beats of
its previous chunk are still due, so the table entry of a slot is read ahead of its first beat. The engine of
each port has ``DMA_LOAD_SLOTS``, the slot round trip over the chunk time of 16 cycles rounded up to a power
of two, which gives 64 on every build, so a stream keeps its 32 reads in flight while up to 32 chunks wait for
the scratchpad or for the last beats of an offset chunk. A buffer column of more than 32
words takes 64-word macros in any case, so each of the 32 RAM parts of a buffer is 64 words of 256 bits in
four 64 x 64 macros instead of six 32 x 46 macros. The two load buffers of rp_dma hold 256 macros in all. By synthesis rp_dma grows from 58,249 to 71,862 um^2 at W64
layout (``make synth-dma-w64_layout``) and from 56,874 to 70,531 um^2 at W32 layout
(``make synth-dma-w32_layout``), and its estimate with layout buffering meets the clock with 130 ps and 10 ps
to spare.

The read rates at 500 cycles of latency that show the slot counts are given in the following table. The ct
load and the key stream of a ksw whose window holds the whole key are of the same size, and each rate counts
beats from the first to the last.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Slots
     - Result
     - Measured by
   * - ct load, 768 beats (W64 layout)
     - 32
     - 0.988 beats/cycle
     - ``make test-review-w64_layout-test_review_stream_rate_500``
   * - key stream, 768 beats (W64 layout)
     - 64
     - 0.990 beats/cycle (0.938 with 32 slots)
     - ``make test-review-w64_layout-test_review_stream_rate_500``
   * - key stream, 512 beats (W32 layout)
     - 64
     - 0.998 beats/cycle (0.998 with 32 slots)
     - ``make test-review-w32_layout-test_review_stream_rate_500``

Key stream
==========

The key port takes one stream micro-operation (``rp_stream_uop_t``) per key switch. The front ``rp_dma_stream``
turns the stream into limb loads for the port's load engine, one per limb-digit, so the reads of successive
limb-digits follow each other at one beat per cycle. Limb-digits are taken group by group, position by position
inside a group (the P primes first, key limbs L to L + k - 1, then the Q primes, key limbs 0 to l - 1) and digit
by digit inside a position. The n-th limb-digit is read from addr + digit x digit_bytes + key limb x N x word
bytes and written to slot n mod window, at window_row + (n mod window) x rows per limb, with the layout of a limb
load. The walk keeps running addresses and rows, so it needs no multiplier. An address is formed as a 32-bit
add whose carry selects an incremented upper half.

The walk over groups, positions and digits and the window credits are kept in ``rp_key_walk``, which the key
generator's sequencer uses as well. The front starts a stream with ``window`` credits and spends one before it
starts each limb-digit. A credit pulse (``credit_i``) of the stream's context adds its count, and credits of
other contexts are ignored. Assertions check that the count stays between 0 and window, and
``dv/formal/credits`` proves the bound and that every spent credit is either back in the count or still owed
by the consumer. One stream runs at a time. The next micro-operation
is taken once every limb-digit of the current one has been handed to the port, so its reads can start while the
last reads of the one before drain. Each limb-digit gives one done pulse after its last row is written, in order,
which makes digits x (l + k) pulses per stream.

A skipped stream, or a stream whose context is set in ``abort_i``, hands every remaining limb-digit to the port
as a skip, one per cycle and without credits. A stream that has started to skip keeps skipping to its end,
because the credits returned meanwhile are dropped. The abort mask is registered once in ``rp_dma``. The load engine
marks its entries of an aborted context, issues no further chunk for them and drops their rows, while reads
already on the bus drain. An entry that is stopped with a chunk partly read still issues the short read that
completes it, because the buffer fills chunk by chunk from one stream of beats. A read error is reported as ERR_MEM once per stream, and from then on the stream is
treated as aborted without waiting for the mask.

The command unit's key-record reads (``rec_rd_*``) have a read client of their own on AXI ID 3, beside the
table client on ID 2. The load engine and the two clients take turns for the read address, starting after
the last one served. The measured figures are listed in the following table.

=============================================================== ==================== ===========================
Figure                                                          Result               Measured by
=============================================================== ==================== ===========================
Key port, stream of 32 limb-digits at N = 2^10, 200 cycles      1.000 beats/cycle    ``make test-dma``
of latency, window 32 and window 8 (W64 full)                                        (``test_stream_rate``)
Longest wait of a key-record read for the port beside a         4 cycles             ``make test-dma``
stream and table reads (W64 full)                                                    (``test_stream_clients``)
=============================================================== ==================== ===========================

The record read takes one of the reads that the key port reserves for records (doc/interface.rst, Key port
reads), so a stream or table reads cannot hold every read the port has. Both reserves are counted on top of
the stream's 32 reads in ``rp_dma_read_issue``, whose limit of reads on the bus is a parameter (34 on the key port, 32 on
the ct port). The shares alone keep the stream at 32 reads, because the load engine of each port has 64
chunk slots (section `DMA`_).

Conversion front end and constant stores
========================================

``rp_scale`` sits between the in-order queue of ``UNIT_BCONV`` and the conversion datapath ``rp_bconv``. It turns
each conversion micro-operation into one pass, answers the three constant channels of that pass from its own
RAMs, and reports the pass's completion as its own. It also answers the constant lookups of the lane step.

Passes
------

Any micro-operation other than ``BOP_NOP`` without ``skip`` is held as a pass until ``rp_bconv`` takes it, and
completes one cycle after the done of that pass. Two passes can be in flight. Each pass carries a tag, which
alternates from pass to pass, and its constant requests carry the same tag, so every request is answered from
the selection of its own pass. A pass that would take the tag of a pass still in flight is taken from the queue
only after the done of that pass. A ``BOP_NOP`` or a skipped micro-operation starts no pass. It completes in the
cycle after it is taken when no pass is in flight, and otherwise waits in a queue of four entries behind the
passes taken before it, so completions leave in micro-operation order. Errors of ``rp_bconv`` are forwarded one
cycle later with their context.

A ``BOP_IP`` micro-operation also frees window space of the key streams. In the cycle of its completion,
``rp_scale`` pulses ``credit_o`` with the context and the micro-operation's ``count``, the number of
limb-digits that each key half may now overwrite. A paired ``BOP_IP`` (``pair`` set, a decomposed key) keeps
both halves in one window and returns 2 ``count``. A skipped ``BOP_IP`` returns its credit in the same way,
because the key streams have written its window slots whether or not the inner product runs. No other
operation returns a credit.

The pass and the constants of source a and target b are chosen as given in the following table, with level l,
k P primes, k_a auxiliary primes and Q primes in the set. Prime indices count the Q primes first, then the P
primes and then the auxiliary primes a_0 to a_{k_a-1}. For ``BOP_DIGIT``, c is the digit's ``count``, f its
``first`` prime and T = l + k - c the targets. For ``BOP_LIFT``, n is ``tgt_count`` and g is ``tgt_first``, or
n = l - 1 and g = 0 when ``tgt_count`` is 0. For the integer operations b is the request index, so b = 0 is the
redundant channel where the operation has one.

=========== ======= ======= ====================================== ======================================= ==============================
Operation   Sources Targets Source a: prime, ymul, est             Target b: prime, corr, aux              Matrix (a, b)
=========== ======= ======= ====================================== ======================================= ==============================
BOP_EXT_QP  l       k       q_a, slot 64 + a, rho_a                p_b, slot 128 + b, 0                    slot 256 + b l + a
BOP_EXT_PQ  k       l       p_a, TBL_MD_YINV + a, rho of p_a       q_b, TBL_MD_CORR + b, 0                 TBL_MD_MAC + b k + a
BOP_LIFT    1       n       q_{l-1}, unused, unused                q_{g+b}, unused, unused                 R^2 mod q_{g+b}
BOP_TQ      l       k       q_a, unused, theta'_a                  p_b, R^2 mod p_b, TBL_TQ_LAMBDA + b     TBL_TQ_OMEGA + b Q + a
BOP_DIGIT   c       T       q_{f+a}, slot 64 + a, rho of q_{f+a}   see below, slot 128 + b, 0              slot 256 + b c + a
BOP_EXT     c       n       prime f + a, slot 64 + a, its rho      prime g + b, slot 128 + b, 0            slot 256 + b c + a
BOP_IP      count   2       none                                   prime f for both, unused, R^2 mod f     none, the key word instead
BOP_ILIFT   l       k_a     q_a, slot 64 + a, unused               a_{b-1}, slot 128 + b, slot 192 + b     slot 256 + b l + a
BOP_IFLOOR  Q       k_a     q_a, slot 64 + a, unused               a_b, unused, slot 192 + b               slot 256 + b Q + a
BOP_ISK     k_a - 1 Q       a_a, slot 64 + a, unused               q_{b-1}, slot 128 + b, slot 192 + b     slot 256 + b (k_a - 1) + a
=========== ======= ======= ====================================== ======================================= ==============================

Every source and target constant also carries the prime's -q^-1 mod R. The slot is the conversion table that
the context's own ``CSR_CONV`` or ``CSR_DIGIT`` fetch wrote. Each context has two slots. ``CSR_CONV`` and
``BOP_EXT_QP`` use slot 0, and ``CSR_DIGIT`` and ``BOP_DIGIT`` the slot in the ``slot`` bit of the csr
micro-operation and in bit 0 of the ``slot`` field of the conversion micro-operation. The command unit holds a
conversion micro-operation until the fetch of its slot is done, so the slot is complete when the pass starts.

Target b of ``BOP_DIGIT`` is the Q prime b below f, the Q prime b + c up to l - c, and the P prime
b - (l - c) above that. The store adds 0, c or Q - l + c to the target index after two compares with f and
l - c, which are fixed for the pass. The pass carries gap_at = f and gap = c, so ``rp_bconv`` writes targets
from f on c limbs further up and the raised digit lands in natural limb order with its own limbs left as they
are.

A ``BOP_LIFT`` with ``tgt_count`` 0 lifts q_{l-1} to every Q prime below it. With ``tgt_count`` above 0 it
lifts onto the n primes from g on, all below l - 1, written at consecutive limbs from ``dst_row``. A tile of a
partitioned set lifts in this way onto its own Q primes during a rescale. The pass carries dst_count = n and
dst_base = g. The target channel reads the prime and -q^-1 of index g + b through the dst_base add it has for
every operation, and the R^2 read of the matrix channel adds dst_base in the same way, between the request
register and the RAM address. Every target is therefore computed with the constants of its own prime, and its
limb equals that target's limb of the full lift.

``BOP_EXT`` converts c = ``count`` sources of prime index f = ``first`` on to n = ``tgt_count`` targets of prime
index g = ``tgt_first`` on, written at consecutive limbs from ``dst_row``. The two runs may be Q, P or auxiliary
primes and never overlap, so a slot holds the whole matrix. The program of a decomposed key uses it both ways,
from a digit to the T primes and from the T primes to one key group.

``BOP_IP`` requests no source or matrix constant. Its two targets both ask for the prime of the limb, and the
aux field answers R^2 mod p from the R^2 region of the corr RAM, the factor by which the partial sums enter.

Integer front-end passes
------------------------

``BOP_ILIFT``, ``BOP_IFLOOR`` and ``BOP_ISK`` become passes of ``BMODE_ILIFT``, ``BMODE_IFLOOR`` and
``BMODE_ISK``. All their ymul, corr, aux and matrix words come from a slot of the context, in the layout of the
int tables of doc/interface.rst. The lift and the fast floor read slot 0 and Shenoy-Kumaresan reads slot 1, as
given by bit 0 of the ``slot`` field. The matrix stride is the pass's source count. The pass fields that differ
between the three are given in the following table. The rows, ``log_n`` and the context come from the
micro-operation as for every pass, and the gap, window and inner-product fields are 0.

=========== ============ ============================ =========== ===========================================
Operation   src_count    dst_count (stored targets)   aux_row     Other
=========== ============ ============================ =========== ===========================================
BOP_ILIFT   level        a_count                      unused      lift_e from the micro-operation
BOP_IFLOOR  level (= Q)  a_count                      aux_row     own limbs of the targets
BOP_ISK     a_count - 1  level (= Q)                  aux_row     the m_sk limb
=========== ============ ============================ =========== ===========================================

A channel pass asks for target indices 0 to dst_count. The channel of ``BOP_ISK`` is m_sk, the last auxiliary
prime, so its target index is formed with dst_base = Q + k + k_a - 1, and targets from 1 on take
p_shift = -(Q + k + k_a) modulo 2^7, which brings index b back to q_{b-1} through the same two compares as a
digit. The channel of ``BOP_ILIFT`` uses no prime, and index 0 returns the prime below a_0. Its corr, aux
and matrix row 0 are the words 128, 192 and 256 + a of the slot, like every other target.

Constant stores
---------------

Every RAM is written only from the constant broadcast of ``rp_csr``: parameter-set words (``valid``) into the
set's region and conversion words (``conv_valid``) into the slot ``slot`` of the context. All eight sets stay resident, so a
command on another set costs no reload. Only the words that a set of the build can use are kept, sized from the
primes per set L. Values of one word keep the build's coefficient width, and rho and theta' keep 128 bits.

The RAMs are listed in the following table.

=============== ============================================= ========================= ======= =======
RAM             Contents                                      Words                     Width   Channel
=============== ============================================= ========================= ======= =======
src prime, qinv primes, -q^-1 mod R                           8 L each                  word    source
ymul            TBL_MD_YINV of each set, slot words 64 + s    24 L                      word    source
est             rho of each set, theta' of each set           16 L                      128 bit source
dst prime, qinv copies of the source RAMs                     8 L each                  word    target
corr            TBL_MD_CORR, slot words 128 + j, R^2 mod q    32 L                      word    target
aux             TBL_TQ_LAMBDA, slot words 192 + b             24 L                      word    target
set matrix      TBL_MD_MAC, TBL_TQ_OMEGA                      16 L^2 / 4                word    matrix
slot matrix     slot words from 256                           16 floor((L + 1)^2 / 4)   word    matrix
matrix R^2      R^2 mod q (rescale builds)                    8 L                       word    matrix
P^-1            TBL_MD_PINV                                   8 L                       word    lookup
q_m^-1          TBL_RS_QINV (rescale builds)                  8 x 2^ceil(log2 L(L-1)/2) word    lookup
=============== ============================================= ========================= ======= =======

A matrix of Q x k with Q + k at most L has at most L^2 / 4 words, and the rescale pairs at most L(L - 1) / 2.
The matrix of modup int has k_a + 1 rows of l words with l + k_a at most L, so at most floor((L + 1)^2 / 4)
words (1,056 at L = 64, 72 at L = 16). The slot matrices therefore have a RAM of their own, with one region of that
size per slot, and the set matrices keep regions of L^2 / 4. Each RAM has one reader, so the source and target
channels each hold their own copy of the primes.

A ``CSR_CONV`` micro-operation makes ``rp_csr`` read the first ``words`` words of a conversion table, rounded up
to whole 64-byte beats, over the path of the parameter-set tables, and broadcast them with ``conv_valid``,
the micro-operation's context and its ``slot``. It is queued in order with the basis micro-operations and checks
no header. A read error ends it with ERR_MEM after the beats in flight have been drained, as for a basis.
Word w is broadcast as index w from the fetch's own address. The two parts of a tqscale int table are therefore two
fetches, slot 0 from addr and slot 1 from addr + 16,384, and the Shenoy-Kumaresan words land at the same slot
indices as the words of the fast floor. The largest int fetch is 256 + 32 x 33 = 1,312 words (modup int with
l = 33 and k_a = 31 at L = 64), well inside the 13-bit ``words`` field.

A basis reads the header word, and refuses a table with log2 N outside 10 to the build's largest, no Q prime,
k_a = 1 or Q + k + k_a above L. The Q, P and auxiliary counts are kept for SET_INFO and ``set_info_o`` (``q_count``,
``p_count`` and ``a_count``). Every per-prime word of an auxiliary prime has a prime index below L, so it reaches
every store keyed by prime index (these RAMs, the lane constants and the twiddle seeds) like the words of
a P prime.

``CSR_DIGIT`` reads a digit's packed table over the same path. Word w of the table is broadcast as slot
index 64 + w below ``size``, as 128 + w - size for the next ``targets`` words, and as 256 + w - size - targets
after them, so the slot has the layout of a conversion table with c sources and T targets. The index is
formed from two subtractions whose borrows select the region. The padding words of the last beat land past the
matrix of the digit and are never read.

A broadcast word is registered, decoded in the next cycle and written in the one after. The low word of rho and
theta' is held in a register until its high word follows, and both are written as one RAM word, so one answer
reads one RAM word per field. The three-cycle write delay is shorter than the path from the done of a fetch to
the first constant request of its pass.

Each channel registers its request together with the selection of the request's tag, forms the RAM addresses
in the next cycle and reads the RAMs, and the RAM outputs are the answer, exactly two cycles after the request. A matrix address b x stride + a is the sum of
the shifted copies of b selected by the bits of the stride (l, k, Q or k_a - 1, fixed for the pass) and a. A slot
matrix address adds the slot's base, a constant multiple of {slot, context} formed and registered with the
request, as one more term of that sum.

Lane-step lookup
----------------

The lane step of moddown and rescale multiplies by [P^-1 R]_{q_i} or [q_m^-1 R]_{q_i}, which the command unit
does not hold. It sends the lane micro-operation with ``lookup`` set and the table word index in
``constant[12:0]``. Only programs push such micro-operations, so they reach ``rp_lane_ctrl`` through the lane
queue. When one is at the head of that queue's buffer, the controller asks ``rp_scale`` once for that word of
the micro-operation's set, writes the answer into the constant two cycles later and clears ``lookup``, and the
candidate is eligible from the next cycle on. Micro-operations without ``lookup`` are dispatched as before, and
transforms still stream back to back. ``rp_scale`` serves indices in TBL_MD_PINV and, in builds with rescale, in
TBL_RS_QINV; any other index returns 0.

``rp_ew`` runs ``LOP_COPY`` as ``LOP_ADD`` with b = 0, reading only src_a, and ``LOP_SMUL`` as ``LOP_FMS`` with
d = 0, reading src_a and src_b. The lanes see only their five element-wise operations.

Basis conversion array
======================

Organisation
------------

The basis conversion array ``rp_bconv`` takes passes from ``rp_scale`` and converts every
coefficient of one polynomial from src_count source limbs to dst_count target limbs. It works on one
scratchpad row at a time, called a block, and it never permutes coefficients, because row r of every limb at
one N holds the same coefficient indices in the same bank positions. The array has one column per lane.
Column c takes coefficients c and c + lanes of every row, one after the other through the same multipliers.

Target b is written at limb dst_row + b, or at dst_row + b + gap for b at or above gap_at. Only ``BOP_DIGIT``
sets a gap, which leaves the digit's own limbs of the raised digit untouched. The inner product (BMODE_IP)
computes, for each block r of one limb with prime p and for each key half h,

   out_h = (sum over a < count of D_a K_h,a R^-2 + S_h) mod p,

with D_a row r of digit a at src_row + a src_step, K_h,a row r of window slot (slot + a) mod window of window h
(aux_row or aux2_row), and S_h row r of the result limb of half h (dst_row or dst2_row) when partial is set, or
0. A paired block (``pair`` set) reads both halves from the window at aux_row, K_h,a at slot (slot + 2 a + h) mod
window, so each half steps by two slots and the window and slot are even. The key words are stored R^2-scaled, so the lazy target sum and the two Montgomery reductions of the other
modes give this result when the MAC operand is the key word, and S_h enters as a term with R^2 mod p.

The parts of one column are listed in the following table. Every multiplier is built from 16 x 16 partial
products and carry-save trees, and every carry-propagate add longer than 64 bits is split over stages.

==================== ======================================== ===================================================
Part                 Size                                     Use
==================== ======================================== ===================================================
y multiplier         W x W Montgomery (``rp_mont``)           y_a = [x_a ymul_a R^-1] mod s_a, made canonical
estimate multiplier  W x 128, signed for BMODE_TQ             the terms of U or V, summed per coefficient
MAC multiplier       W x W into a carry-save sum              the target sum, one term per cycle; the operand is
                                                              the broadcast constant, or the column's own key
                                                              word in BMODE_IP
side multiplier      16 x W                                   v corr_b of BMODE_EXT, the start of each target sum
reducer              two Montgomery reductions                canonical out_b, negated for BMODE_LIFT when v = 1
==================== ======================================== ===================================================

Shared control words move through two stage pipelines beside the columns, one for the read side (front) and
one for the terms (back), and carry the constants that the columns use at each stage. y values are kept in a
y buffer RAM of six entries per limb (three buffers, two coefficients per column). The key rows of BMODE_IP
go to a key buffer RAM of the same width with 2 g entries per buffer (g the largest group, 16 full and 4
layout), because the MAC multiplier needs a digit and a key word of the same column in the same cycle. The v
of each coefficient is kept in registers of the column, also per buffer. Up to four blocks are in flight, each
with its own descriptor. Blocks take the three buffers in turn, and the front and the term sequencer each
count the buffer modulo 3 beside the block number, which the control words carry.

Pipeline
--------

The front (``rp_bconv_front``) takes the passes and reads the src_count source rows of a block, and for
BMODE_TQ then the dst_count aux rows. A read is never chosen in the cycle in which another read is granted, so
read data arrives at most every other cycle and both coefficients of a column pass through one multiplier. The source constants are requested one cycle
after the grant. Row data and constants are registered when they arrive, and the two coefficients of a column
enter the front pipeline on the next two cycles. The y value is written to the y buffer 8 cycles later. The
estimate terms are summed per coefficient in carry-save form, and after the last source the sum is rounded
and v is written. A block becomes available to the terms when its last v is written (its last row for
BMODE_LIFT and BMODE_IP).

A BMODE_IP block reads its count digit rows, the count key rows of half 0, those of half 1, and, when partial
is set, S_0 and S_1, which is 3 count + 2 rows at most and so fits the y buffer beside the key buffer. Every
row is stored without a y multiplication or an estimate and asks for no source constant. Digits go to y entries
0 to count - 1, the partial sums to entries count and count + 1, and the keys to key entries h count + a. A
register holds the limb row of the next read, updated from the phase, the index inside the phase and a window
slot that wraps by compare, so a read address costs one add. S_h is read before the block's own write of the
same row, which follows its last term.

The term sequencer ``rp_bconv_term`` runs a block target by target. Within a target it issues the terms in
order, each term for the two coefficients of every column on two consecutive cycles. It requests the target
constants at the first term and one MAC constant per source and target (none in BMODE_IP). Terms never wait
inside a target. Before the first term of a target the sequencer waits for a free row of the 16-row result buffer
(``rp_bconv_result``), which is written by the reducers in two halves and emptied by the scratchpad writes. Writes have priority over reads. A block may claim its buffer
once the block that used the buffer before, three blocks earlier, has been released, or has at most 10 term
cycles left, because the first write of the new block cannot come earlier than 13 cycles after its claim.
The sequencer counts the cycles left only within the last target of a block, because a wait for a result row
can come before any earlier target, so the window is shorter when the last target has fewer than 10 term
cycles. Assertions of ``rp_bconv_ctrl`` check that the blocks in flight hold distinct buffers and that every y
and key entry is read by the block that wrote it before it is written again.

The terms of each mode are given in the following table.

============ =============================================================== ===============================
Mode         Terms of one target, each on two cycles                         Term cycles per block
============ =============================================================== ===============================
BMODE_EXT    y_a mac(a, b) for every source; v corr_b enters by the side     2 src_count dst_count
             multiplier
BMODE_LIFT   z mac(0, b); the reducer negates the result when v = 1          2 dst_count
BMODE_TQ     x_a mac(a, b) for every source, x'_b aux_b, then the magnitude  2 (src_count + 3) dst_count
             of v times corr_b (or p_b - corr_b when v < 0) as a low word
             and a high part one word up
BMODE_IP     D_a K_h,a for every digit, from the y and key buffers, then     4 (count + partial)
             S_h aux_h when partial is set
BMODE_ILIFT  channel: y_a mac(a, 0) for every source; stored target b:       2 (l + k_a (l + 1))
             y_a mac(a, b + 1) for every source, then the v term
BMODE_IFLOOR y_a mac(a, b) for every source, then x'_b aux_b                 2 k_a (Q + 1)
BMODE_ISK    channel: y_a mac(a, 0) for every source, then e_sk aux_0;       2 k_a (Q + 1)
             stored target b: y_a mac(a, b + 1) for every source, then the
             v term
============ =============================================================== ===============================

Each constant channel serves its requests of a pass in the order of passes: the source channel src_count
requests per block, the target channel dst_count and the MAC channel src_count dst_count, and BMODE_IP asks
only the target channel, twice per block. The integer passes differ as given in section `Integer array passes`_.
Each request carries the tag of its pass. A new pass is taken as soon as the reads of the previous pass have
been chosen, so the front reads the next pass while the terms of the last blocks of the previous one run. A pass completes when its last row write has been granted, and one
ERR_ECC is reported per pass at its first uncorrectable read.

Integer array passes
--------------------

The integer passes BMODE_ILIFT, BMODE_IFLOOR and BMODE_ISK compute y_a as BMODE_EXT does, canonical in
[0, s_a), and have no estimate, so a block is available to the terms once its last row is in the y buffer. The
aux rows (x'_b of BMODE_IFLOOR at aux_row + b, the m_sk limb e_sk of BMODE_ISK at aux_row) are read after
the sources and stored as read, without a source constant.

BMODE_ILIFT and BMODE_ISK have a redundant channel, which is target index 0 of the constant requests, while
stored target b has index b + 1. The channel runs through the MAC multiplier and the accumulator like a
target, but its sum is not written. In BMODE_ILIFT the low 32 bits of the sum are resolved by a separate adder
in the cycle after the last term, and the low lift_e bits of them give u. In BMODE_ISK the normal reducer
gives the canonical u modulo m_sk, whose prime and Montgomery constant come as the target constants of index
0. The column keeps u and the sign of the centred v (v = u - m when u >= 2^(lift_e - 1), or 2u > m_sk) in
its v registers of the block's buffer. Every stored target then takes one v term of one term cycle, the
product u corr_b with corr_b = [K R^2], to which the MAC multiplier adds aux_b = [-m K R^2] as one more row
when v is negative, so the term stands for v K.

A v term may issue L cycles after the channel's last term, with L = 5 for BMODE_ILIFT and L = 19 (W64) or 16
(W32) for BMODE_ISK, whose channel passes the whole reducer. To hide this, block r runs the channel of block
r + 1 before its own first stored target at which block r + 1 is filled, if block r + 1 belongs to the same
pass. The look-ahead never crosses into the next pass, because that pass may wait for work that waits for this
one. The first block of a pass, and any block whose channel did not run ahead, runs its own channel first. The
v term of a stored target waits until the channel's v is written, and this wait is at most L - 2 src_count - 1
cycles after the start of that stored target. When each block's channel runs ahead before the first stored
target of the block before it, a stream of blocks takes max(T, L - 2 src_count - 1) cycles per block, with T
its term cycles, plus that wait once for the first block of each pass. Assertions of ``rp_bconv_term`` and
``rp_bconv_ctrl`` check that the look-ahead stays inside one pass, that a block's channel runs once and before
its stored targets, and that each column's v was written for the block that reads it.

The constant requests of one block are given in the following table. The target and MAC requests of a
block's channel come before those of its stored targets and, by the look-ahead, between the stored targets
of the block before it. rp_scale answers them by index, so their order between blocks does not matter.

============ ============================== ======================================= ==================================
Pass         Source channel                 Target channel                          MAC channel
============ ============================== ======================================= ==================================
BMODE_ILIFT  a < l                          b = 1 .. k_a (none for the channel)     (a, 0), then (a, b), b = 1 .. k_a
BMODE_IFLOOR a < Q (none for the aux rows)  b < k_a                                 (a, b), b < k_a
BMODE_ISK    a < k_a - 1 (none for e_sk)    b = 0 (channel m_sk), b = 1 .. Q        (a, 0), then (a, b), b = 1 .. Q
============ ============================== ======================================= ==================================

Widths and latencies
--------------------

The widths and latencies are given in the following table. The target sum holds every sum of the seven
modes for primes of the specification's range, and the estimate sum holds 64 terms of up to 63 + W bits. The
largest integer sums are a BMODE_ILIFT channel at l = 62 and lift_e = 32 on W32 (62 products below 2^63,
so below 2^69) and a stored integer target on W64 (63 products below 2^120, so below 2^126). The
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
EXT l = 2, k = 6    819 (768)        430 (384)        6,195 (6,144)    6,190 (6,144)
EXT l = 6, k = 2    827 (768)        438 (384)        6,203 (6,144)    6,198 (6,144)
LIFT k = 7          487 (448)        260 (224)        3,623 (3,584)    3,620 (3,584)
TQ l = 4, k = 2     955 (896)        502 (448)        7,227 (7,168)    7,222 (7,168)
DIGIT c = 2, T = 4  563 (512)        302 (256)        4,147 (4,096)    4,142 (4,096)
=================== ================ ================ ================ ================

About 40 to 60 cycles of each pass fill and drain the pipelines. The same test then hands the pass over three
times back to back. The spacing of the done pulses, which is the cycles per pass of a stream of passes, is
given in the following table beside the term cycles.

=================== ================ ================ ================ ================
Pass                W64 full         W32 full         W64 layout       W32 layout
=================== ================ ================ ================ ================
EXT l = 2, k = 6    768 (768)        384 (384)        6,144 (6,144)    6,144 (6,144)
EXT l = 6, k = 2    768 (768)        384 (384)        6,144 (6,144)    6,144 (6,144)
LIFT k = 7          448 (448)        224 (224)        3,584 (3,584)    3,584 (3,584)
TQ l = 4, k = 2     896 (896)        448 (448)        7,168 (7,168)    7,168 (7,168)
DIGIT c = 2, T = 4  512 (512)        256 (256)        4,096 (4,096)    4,096 (4,096)
=================== ================ ================ ================ ================

Every pass of the table runs at its term cycles in a stream. The terms of a block can start once its last v
is written, which at W64 full is 28 cycles after its claim for two sources and 37 cycles for six. A block
claims its buffer in the claim window of the block three earlier, so the front has the term cycles of two
blocks and the window to fill it, which is more than that time for every pass of the table.

With two buffers the front had only the term cycles of one block and the window. The stage counters of the
unit testbench (``dv/unit/bconv/bconv_trace.sv``, bound to ``rp_bconv_ctrl``) traced the gap to the terms,
which waited for a filled block, on the RTL with two buffers (``make perf-bconv-w64`` with ``RTL_DIR`` set to
a copy of it). In three digit passes back to back the terms issued in 1,536 and waited for a filled block in
457 of 1,993 busy cycles, and never waited for a result row or a scratchpad grant. The digit's last target has
4 term cycles, so each block claimed its buffer 13 cycles after the first term of the block two earlier and
was filled 28 cycles after the claim. Every second block therefore started 24 cycles after the one before
instead of 16, and the pass took 650.5 cycles. The extensions waited in the same way for 81 (l = 2) and 183
(l = 6) of their busy cycles, a block of six sources being filled 36 to 37 cycles after its claim.

The inner product is bound by its reads. A block of count = 3 reads 9 rows (11 with partial sums) at one read
every other cycle, against 12 (16) term cycles, so its pass takes about 2 (3 count + 2 partial) cycles per
block. The same test measures it with both key halves in one window, beside the read cycles of the pass, in
the following table.

======================== ================ ================ ================ ================
Pass                     W64 full         W32 full         W64 layout       W32 layout
======================== ================ ================ ================ ================
IP count = 3             635 (576)        334 (288)        4,742 (4,608)    4,654 (4,608)
IP count = 3, partial    772 (704)        402 (352)        5,812 (5,632)    5,682 (5,632)
======================== ================ ================ ================ ================

Beyond the fill and drain, about one cycle per block is lost because a result write takes the scratchpad in a
cycle in which the next read could have been chosen, since writes go first.

The integer passes are measured at N = 2^10, so a pass has 64 blocks in the layout builds, alone and then
three times back to back, by ``test_cycles_per_pass`` and, for the smallest blocks, ``test_int_small_blocks``,
through ``make test-bconv-w64_layout`` and ``make test-bconv-w32_layout``. The full-size builds were not
measured for them. The following table gives the cycles of one pass alone and, after the slash, the spacing of
the done pulses back to back, each beside the term cycles of the pass. l is the number of sources (Q primes of
BMODE_ILIFT and BMODE_IFLOOR, primes of B in BMODE_ISK), k_a the A primes and Q the Q primes of BMODE_ISK.

====================== ========================== ========================== ==================================
Pass                   W64 layout                 W32 layout                 Bound back to back
====================== ========================== ========================== ==================================
ILIFT l = 6, k_a = 7   7,089 / 7,040 (7,040)      7,086 / 7,040 (7,040)      7,040
IFLOOR l = 6, k_a = 7  6,335 / 6,272 (6,272)      6,332 / 6,272 (6,272)      6,272
ISK l = 6, Q = 6       6,323 / 6,272 (6,272)      6,320 / 6,272 (6,272)      6,278 (W64), 6,275 (W32)
ILIFT l = 1, k_a = 2   679 / 642 (640)            676 / 642 (640)            642
IFLOOR l = 1, k_a = 2  567 / 525 (512)            552 / 512 (512)            512
ISK l = 1, Q = 1       1,073 / 1,032 (512)        941 / 903 (512)            1,040 (W64), 845 (W32)
====================== ========================== ========================== ==================================

The bound is 64 max(T, L - 2 l - 1) + max(0, L - 2 l - 1) cycles, from the wait bound of section `Integer
array passes`_. The large passes run at their term cycles. Two of the smallest miss the bound and are listed as known
failures. IFLOOR l = 1 on W64 layout loses 13 cycles per pass because its 8 term cycles per block leave a
claim window of only the last target's 4 cycles, which is shorter than the time the front needs to fill a block
of three rows. ISK l = 1 on W32 layout takes about 14.1 cycles per block against 13. The likely cause, reasoned from
the claim rule and not traced, is that the claim window of a block opens only once its channel's v is ready,
so the next block is sometimes not yet filled when its channel should run ahead, and it then runs its own
channel and waits.

Automorphism unit
=================

``rp_auto`` takes the micro-operations of ``UNIT_AUTO`` in order. Each one permutes one evaluation-domain limb
of 2^log_n coefficients from src_row to dst_row, where position p of the destination takes position
brv((k brv(p) + (k - 1) / 2) mod N) of the source. The data is only moved, so the unit serves any prime and
both word sizes. It reads each source row once and writes each destination row once, always as a whole row.

Row decomposition
-----------------

A limb has R = N / (2 x lanes) rows, and a row holds 2^m = 2 x lanes positions. The low m bits of p are the
high bits of brv(p), and the low bits of k brv(p) + (k - 1) / 2 depend only on the low bits of brv(p). The
row of a source position therefore depends only on the row of its destination, and each destination row takes
all its coefficients from one source row. For step s = 0 to R - 1 the unit computes
w = ((k - 1) / 2 + s k) mod N with one add per row, and the rows and the in-row permutation of that step are
given in the following table, with brv over the bits of R or of 2^m.

=========================== ======================================================================
Quantity                    Value for step s
=========================== ======================================================================
Destination row             brv(s)
Source row                  brv(w mod R)
Carry c                     floor(w / R) mod 2^m
In-row source of position x brv((k brv(x) + c) mod 2^m)
=========================== ======================================================================

Because k is odd, bit j of k y + c is bit j of y xor a function of the lower bits of y. In position terms,
bit j of the in-row source is bit j of x xor a function of the bits of x above j, and such a map routes
through one butterfly network of m stages without conflicts. Stage t swaps the coefficients whose positions
differ in bit m - 1 - t, and it has one switch for each value of the position bits above that bit. The switch
is bit t of k y + c for y below 2^t, taken from a table of k y mod 2^m that is loaded once per limb, so each
row costs 2^m - 1 short adds. Both rows keep their banks in the order of their own sweep mask. The source mask
flips whole stages and the destination mask reorders the switches of each stage, so the network needs no
separate bank rotation.

Pipeline
--------

The stages of one row are given in the following table.

=================== ==================================================================================
Stage               Work
=================== ==================================================================================
Sequencer           step s, w and the switch settings of the row; one row per cycle
Row register        source and destination addresses, switch settings
Request             one registered request, held until its grant
Scratchpad          read data 4 cycles after the grant (RP_SPAD_LAT)
Read register       the source row and its switch settings
Network             the m stages in one cycle, written into the row buffer
Row buffer          8 rows in a RAM, read again in every cycle its write waits for a grant
=================== ==================================================================================

Buffer writes go ahead of reads, and a row is read only while the buffer has room for it, so read data is
never lost. A row spends about 8 cycles from its read grant to its write grant, and with one read every other
cycle the 8-row buffer leaves room for grant stalls. The sequencer holds a limb back while an older
micro-operation in the unit still writes rows of its source.

The micro-operation table (``rp_uop_table``) and the request register (``rp_spad_req_reg``) are the modules
that the element-wise sequencer uses as well. The table holds four micro-operations with their dependency
matrix, and the unit supplies only the overlap of a new source with each destination. The request register
holds one request until its grant, chooses a buffer write ahead of a read, and gives the buffer entry to read
again while a write waits.

The row buffer is cut into slices of up to 8 banks, each with its own registers for both ports, so no address
or enable net drives the macros of more than one slice. The registers of the write port are the fill count
and the write strobe. Those of the read port are the read pointer, the entry of the pending write and a flag
that a write is pending, so the grant selects between two registered addresses in each slice. The read
enable is registered one cycle ahead and is high while rows are ready or arriving or a write is pending,
which covers every cycle that needs a read. The rows read in the other cycles are taken by no request.

A micro-operation completes one cycle after the grant of its last row write, and a skipped one completes when
it reaches the head of the unit's table, so completions keep their order. A write that belongs behind a
skipped micro-operation waits until the skipped one has completed. The first uncorrectable read of a
micro-operation reports ERR_ECC once, and the remaining rows are still written.

Cycles per limb
---------------

A limb needs 2 R scratchpad accesses. The cycles from the acceptance of a micro-operation to its completion
without grant stalls, for one limb alone and per limb in a stream of eight, are given in the following table.
They are measured by ``test_cycles_per_limb`` through ``make perf-auto-w64``, ``make perf-auto-w32``,
``make perf-auto-w64_layout`` and ``make perf-auto-w32_layout``.

====== ====================== ====================== ====================== ======================
N      W64 full               W32 full               W64 layout             W32 layout
====== ====================== ====================== ====================== ======================
2^10   26 / 17.2 (R = 8)      15 / 9.1 (R = 4)       138 / 129.2 (R = 64)   138 / 129.2 (R = 64)
2^11   41 / 33.1              26 / 17.2              265 / 257.1            265 / 257.1
2^12   71 / 65.1              41 / 33.1              519 / 513.1            519 / 513.1
2^13   138 / 129.2            71 / 65.1              --                     --
2^14   265 / 257.1            138 / 129.2            --                     --
2^15   519 / 513.1            265 / 257.1            --                     --
2^16   1,034 / 1,025.2        519 / 513.1            --                     --
====== ====================== ====================== ====================== ======================

In a stream a limb takes 2 R cycles and about one more for the sequencer to load the next micro-operation.
A limb alone adds about 10 cycles of pipeline fill. The one-cycle network is synthesized with the unit
(``make synth-auto-w64``, ``make synth-auto-w32``, ``make synth-auto-w64_layout``), and its timing is given in
the results.

Key generator
=============

``rp_prng`` regenerates half 1 of a key into its window in the scratchpad. It takes one stream micro-operation at
a time, in order, and walks its limb-digits in the order of ``rp_stream_uop_t``. Each limb-digit of N
coefficients is split into chunks of 128 coefficients, and every chunk is one SHAKE128 stream of its own over the
seed, the digit, the key limb and the chunk index. The chunks are generated in parallel by the SHAKE128 cores
and written back in order. Their count is the field ``prng_cores`` of ``rp_cfg_t``, six in every build, and the
unit takes 1 to 6. The unit contains the modules listed in the following table.

================== ==============================================================================================
Module             Role
================== ==============================================================================================
rp_prng_seq        micro-operation, chunks of each limb-digit, prime store, events
rp_key_walk        walk over groups, positions and digits, window credits (shared with ``rp_dma_stream``)
rp_prng_core       one SHAKE128 core: two stages of two Keccak-f[1600] rounds that alternate two chunk streams
rp_prng_round      two rounds of Keccak-f[1600], combinational
rp_prng_sampler    rejection sampling of one stream into its 128-word chunk buffer
rp_prng_writer     in-order pick-up of chunk rows, bank placement and row writes into the window
================== ==============================================================================================

Chunk generation
----------------

The sequencer reads the prime of each limb-digit from its store (``rp_ram_1r1w``, every set, filled from the
parameter-set words at TBL_PRIME + i), spends one credit and then offers the chunks of that limb-digit one by one,
each tagged with a sequence number. A core stream takes a chunk only at the end of a permutation. The absorbed
state is the 38-byte message with the SHAKE padding (0x1F after the message and 0x80 in byte 167), and every
later permutation gives one squeeze block of 168 bytes.

A core holds two states. Each cycle the first stage applies two rounds to one of them and the second stage two
rounds to the other, and the states then change places, so a permutation of 24 rounds takes 12 cycles and each
core gives two blocks every 12 cycles. Each stage holds two rounds of logic, because four rounds in one cycle do
not fit the clock. The six cores start two phases apart after reset, so exactly one of the twelve streams ends
a permutation in every cycle. A single job register is therefore enough to feed all of them. With fewer cores the
phases of the missing ones stay unused, and no stream ends a permutation in those cycles.

The sampler of a stream copies its block into a shift register and tests 128 bits per cycle (two W64 or four
W32 words), so a block is read in 11 cycles, before the next one arrives. Each word is masked to the bit length of
the prime and kept if it is below the prime, and kept words are appended to the chunk buffer. Once 128 words are
kept, the rest of the stream is dropped and the chunk waits for the writer. The chunk counts as complete in the
cycle in which its last words are written, so a stream whose last words land in the cycle of its boundary takes its
next chunk at that boundary and not one permutation later.

In the W32 builds every stream also has a second chunk buffer. A full chunk moves there when that buffer is
empty, and the stream takes its next chunk at its next boundary. The copy is made in the following cycle from
the registered chunk buffer, which a new chunk does not write before its first block, and the chunk buffer is
offered to the writer in that cycle. A W32 row of the layout-size build carries
exactly the 64 bytes of the target, so the writer must find the next row at the head in every cycle, and the
twelve streams fill chunks only about 7 % faster than that at the worst primes (see Throughput). Without the
second buffer a finished stream idled until the writer reached its chunk. The W64 builds have enough margin and
keep one buffer per stream.

Reorder and writer
------------------

The chunk buffers of the twelve streams form the reorder buffer. Each stream offers the writer one chunk with
its sequence number and its count of kept words. In the W32 builds that is the chunk in the second buffer, or
else the one being filled, because the second buffer always holds the older chunk. The writer looks for the
chunk whose sequence number is next and takes one row of it per cycle. A row of the full-size builds holds one
complete chunk (W64) or two (W32). The writer places word w of sweep row r in bank w xor the sweep mask of
row r (doc/interface.rst, Scratchpad layout) and writes the row at window_row + slot x rows per limb + r, where
slot counts limb-digits modulo the window. A row is held until its grant. The done pulse of a limb-digit follows the grant of its last
row, and the stream ends when every limb-digit has given its pulse.

In the layout-size builds a chunk spans eight rows. Once the first row of a stream is written, the writer takes
a row of the head chunk as soon as its 16 words are kept, so a late chunk delays the writer only by the cycles by
which its last row is late. The last row waits for the complete chunk, whose pick-up frees the buffer. The first
chunk of a stream is taken only when it is complete. Taking it earlier would end a stream up to 7 cycles sooner,
but its rows would then be spread over the 80 or so cycles in which it is sampled. The assertions
``sampled_rows_only`` and ``head_stays_in_slot`` of rp_prng_writer and ``sampled_word_stable`` of
rp_prng_sampler check that a row holds kept words only, that the rows of a chunk come from one stream, and
that a kept word does not change while it is offered.

A skipped micro-operation, or a stream whose context is set in ``abort_i``, clears every stream and the row
stage, lets a row already offered to the scratchpad finish, and then gives the remaining pulses, one per cycle.
``err_o`` is never raised.

Throughput
----------

At a prime just above a power of two about half of the words are kept. The twelve streams then squeeze about 84
kept bytes per cycle, but each chunk drops the rest of its last block and waits one permutation for its next
absorb, which leaves about 69 bytes per cycle in the W32 builds and 72 to 74 in the W64 builds. The rates of the
following table were measured over a stream of ten limb-digits at N = 2^12 with every grant given, from the first
to the last row write. ``test_rate_worst_primes`` draws one seed and the primes, and ``test_rate_seeds`` repeats
the measurement with the stream seeds of generators 20 to 31 at both primes (24 runs) and gives the lowest rate.
Each run must reach at least 64 bytes per cycle. From the micro-operation to the last done pulse the rates are
2 to 3 bytes per cycle lower, because that span adds 100 to 175 cycles, most of them before the first complete
chunk.

=========== ================== ============ ============== ============ ==========================================
Build       Primes             Rate         Lowest of 24   Target met   Measured by
=========== ================== ============ ============== ============ ==========================================
W64 layout  20 bit, 60 bit     72.1, 71.5   70.9           yes          ``make test-prng-w64_layout``
W32 layout  20 bit, 31 bit     64.0, 64.0   64.0           yes          ``make test-prng-w32_layout``
W64 full    20 bit, 60 bit     73.5, 73.0   72.0           yes          ``make test-prng-w64``
W32 full    20 bit, 31 bit     68.7, 68.9   68.1           yes          ``make test-prng-w32``
=========== ================== ============ ============== ============ ==========================================

A W32 layout row carries 64 bytes, so that build's writer caps the rate at the target itself. It writes a row in
every cycle from the first row to the last (2,560 rows in 2,559 cycles) in both runs of
``test_rate_worst_primes`` and in 23 of the 24 runs of ``test_rate_seeds``. In the other run (seed 20, 31-bit
prime) the second chunk is complete one cycle after the writer is ready for its last row, so the 2,560 rows
take 2,560 cycles, exactly 64.0 bytes per cycle.

Tile link unit
==============

``rp_link`` connects a tile to its ring neighbours for partitioned sets (doc/interface.rst, section Partitioned
sets). It receives packets from the upstream tile, writes the DATA packets of its own commands into their
receive regions and forwards packets that go on, and it sends the READY of every opened command and the DATA
packets of the send micro-operations of ``UNIT_LINK_TX``. It reports one ``UNIT_LINK_TX`` event per send and one
``UNIT_LINK_RX`` event per exchange of an opened context. A packet carries one scratchpad row in F = banks / 4
data flits (16 on the full-size builds, 2 on W64 layout, 1 on W32 layout), and every row moves in one
scratchpad access. The unit contains the modules listed in the following table.

================ ===================================================================================================
Module           Role
================ ===================================================================================================
rp_link          link state, credits of the downstream buffer, output choice, scratchpad port
rp_link_rx       input buffer of B packets, decode, stream into the row register and the output, credits returned
rp_link_tx       READY queue, send queue, READY wait, row reads, staging and injection
rp_link_ready    READY counts: per peer tile, a 6-bit count of the READYs received
rp_link_ctx      receive contexts, exchange ordinals, sequence map, exchange and error events
================ ===================================================================================================

Link state and credits
----------------------

The link is on while LINK_CTRL.ENABLE is set on a ring of two or more tiles and the tile is not down, and the
tile drives ``up`` while the link is on. The link is live (LINK_STATUS.UP) once the registered input also shows
``up`` from upstream. The tile goes down when that input falls after it was seen, or when the input side finds
a protocol error. It then drops ``up``, pulses ``status_o.down`` and stays down until ENABLE is cleared. The
states are given in the following table.

=============== ============================ ==============================================================
State           Condition                    Ports
=============== ============================ ==============================================================
off             reset, ENABLE 0, or down     ``tx_o`` and ``rx_credit_o`` 0, flits and credits ignored
on              enabled and not down         ``up`` driven, credits from downstream counted
live            on and ``up`` seen upstream  flits accepted, credits returned, packets sent
=============== ============================ ==============================================================

While the link is not live the input buffer is emptied and every flit is discarded. While it is off the credit
count is held at 0 and the READY counts and the READY queue are emptied.

The input buffer holds B packets, chosen per F from the credit loop (section `Link throughput`_): 6 at F = 1,
5 at F = 2 and 3 at F = 16. B credits are returned in the first B cycles after the link becomes live, and one
for every slot that frees. The credit pulse is registered from the free of the slot, and a registered credit
input counts in the cycle it is seen, so that a start can spend it at once. A forwarded packet starts with one
credit and an injected one with two, and only on an idle output. Forwarding goes first. The source of a packet
presents its header in the start cycle and data flit f in cycle f + 1 after it, so a packet leaves in F + 1
consecutive cycles.

Receive pipeline
----------------

The stages of a received packet are given in the following table, with the cycle of each stage counted from the
start of the packet on the upstream tile when nothing waits.

================ ========= =============================================================================================
Stage            Cycle     Work
================ ========= =============================================================================================
Input register   2         ``rx_i`` registered; header into the slot's header register, data flit f into buffer RAM f
D1               3         header of the oldest undecoded slot, taken straight from the input when none waits; lookup
D2               4         checks, row address base_row + x xchg_rows + index, READY count, events
Stream           4 + f     data flit f read from the buffer, into the row register and the output
Row write        5 + F     the whole row shown to the scratchpad port until its grant
Free             6 + F     slots free in arrival order once written and forwarded, and the credit pulse follows
================ ========= =============================================================================================

A decoded packet starts its stream when the row register is free (or granted in that cycle) for a packet it
writes, and when the output starts it for a packet that goes on. Each flit is read at least one cycle after it
was written, and an upstream packet never pauses, so a stream may start while its packet still arrives. The
buffer holds F RAMs of B words (``rp_ram_1r1w``), so that the stream can read any flit while the next packet
arrives into another slot.

A header whose flit count is neither 0 nor F is not stored and is a protocol error. A DATA packet is for this
tile when it is a broadcast from another tile or names this tile. It is written when the context of its n is
open, its tag equals the command's, x is below xchgs, x is expected and has not arrived, its index is below
xchg_rows, and its flit count is F. A packet of a context opened failed and a poisoned packet write nothing. Any
other DATA packet for this tile, and a malformed packet, is a protocol error: it is discarded, pulses
``status_o.protocol``, and the tile goes down from the next cycle, which ends every exchange in flight. A
packet goes on when it names another tile, or when it is a broadcast (every READY is one) and the downstream
tile is not its source.

An exchange counts as received when the slot of its last packet (index xchg_rows - 1) frees. For a written
packet that follows the grant of its row write, and for a poisoned packet its decode. Slots free in arrival
order, so every earlier row of the exchange has landed by then, also when the last packet is poisoned.

Contexts and events
-------------------

An open records ctx, n, tag, failed, the exchange ordinal, xchgs, base_row and xchg_rows, sets the pending mask
to the expected exchanges below xchgs, and maps n mod 16 to ctx. The exchange ordinal counts the opens from 0
while the link is on. The commands in flight hold distinct n mod 16, because at most 16 descriptors are fetched
ahead of RETIRED. A lookup compares the whole n and the tag with the record.

The event stage keeps, for every context, the index of its next exchange. An exchange whose turn has come gives
its event once it is not pending, that is at once when it is not expected. A context that has ended (the link
turned off, or an open while it was off) gives its remaining events without waiting, but not while a row write
is still held at the scratchpad port. One event leaves per cycle, round-robin over the contexts, and a context
that gave an event sits out one cycle.

Errors are ERR_POISON (a poisoned packet received for the context) and ERR_LINK (the link turned off while the
context was open, or an open while it was off), each at most once per open. A context opened failed gives no
error of its own, because the command unit retires that command POISONED itself. An error is given only while
the command can still take it: while events are outstanding or a send of the context is in the unit. The last
event of a context and the completion of a send both wait while the context owes an error, so the error always
reaches the command first.

READY counts
------------

A READY carries no status. Each peer tile has a 6-bit count of the READYs received from it, written in the
cycle after the READY is decoded and cleared while the link is off. The send at the head of the send queue waits
until every other tile of the ring has a count of at least its ordinal e plus 1. A peer's count runs at most 32
ahead of the oldest waiting send, because a peer retires an exchanging command only after every tile has issued
it and holds at most 16 in flight, and a send waits only while the count is behind. The count and e + 1 are
therefore compared modulo 64 in a window of 32: the send holds its READYs when count - (e + 1) modulo 64 is
below 32.

Send pipeline
-------------

Opens queue their READY (four entries) while the link is on, and a READY is sent once the link is live. Sends
queue in a FIFO of two. The head send looks up the n, tag and ordinal of its context, waits one cycle for the
counts' registered answer, and waits until every other tile holds its ordinal. It then makes one job per
packet, one per cycle, into a staging ring of two rows (F of 4 or more) or four rows (F of 1 or 2). A job with
data requests one row read, and the next job can request its read in the cycle the previous one is granted.
Its read data, with ``err_double``, lands in F staging RAMs. A job of a send with skip, of an aborted context,
or of a tainted context (failed at open, or an uncorrectable row already read) is header-only and poisoned, with
no read. The head job starts when its row has arrived, and it goes poisoned if the context was aborted or
tainted since. An uncorrectable row poisons its packet and gives ERR_ECC once per open of the context. A
received poisoned packet does not taint the tile's own sends.

A READY goes out ahead of the data, so a peer never waits for it behind a send that itself waits. A send
completes when its last packet has left, through a completion queue of four. With the link off, sends complete
at once after any job they had staged, queued READYs are dropped, and no packet is injected. Reads already
granted still return and are discarded.

Scratchpad port
---------------

The row write of the input side and the row read of the send side stay in their own registers until granted.
The port shows one of them and keeps showing it until its grant, and when it shows neither, the write goes
first. The row write therefore waits for at most one row read, and the send side prepares its next read while a
write is shown. Every bank takes the same row. The write data stays in the row register of the input side until
the grant, and a write already shown when the link turns off is held until its grant and marks no slot.

Bounds and checks
-----------------

The bounds the unit keeps, and the assertion that checks each, are given in the following table.

==================================================== ================================================================
Bound                                                Assertion
==================================================== ================================================================
Downstream credits between 0 and B                   ``credits_bounded``, ``start_with_credit`` (rp_link)
Ports quiet while the link is off                    ``quiet_when_off`` (rp_link)
A header only into a free slot                       ``no_flit_without_slot`` (rp_link_rx)
Credits owed upstream at most B                      ``owed_bounded`` (rp_link_rx)
Forward and row write once per packet, in order      ``forward_once_in_order``, ``write_once_in_order`` (rp_link_rx)
A slot frees in order, after its forward and write   ``free_in_order_after_both``, ``slots_match_count`` (rp_link_rx)
Row register filled within F + 1 cycles              ``filling_bounded`` (rp_link_rx)
A started packet never pauses                        ``no_pause`` (rp_link), ``start_of_staged_job`` (rp_link_tx)
One source on the output                             ``one_source`` (rp_link)
A shown request held until its grant                 ``request_held`` (rp_link)
Exactly xchgs events per open                        ``event_count_exact``, ``event_of_open_context`` (rp_link_ctx)
Errors only while the command is in the unit         ``error_while_alive`` (rp_link_ctx)
Forwarding within 2 x 15 + 2 F cycles                ``forward_bounded`` (rp_link)
==================================================== ================================================================

A decoded packet that goes on waits, in cycles with a credit held, for the stream and the fill of the packet
before it (F + 1 cycles), for that packet's row write, which waits for at most one row read, each granted within
STARVE_CYCLES + ports - 1 = 15 cycles, and for at most F cycles of an injected packet on the output.

The proof ``link`` (``make formal-link``) checks the receive side, rp_link_rx at W32 layout (F = 1, B = 6),
with a model of the upstream tile that starts a packet only on a held credit, fixed answers of the context
lookup, forward starts only when requested, and every row write granted within 4 cycles. It proves, by bounded
model checking to a depth of 18 cycles, that the upstream never holds more than B credits and that held, owed,
in-flight and used credits add up to B, the properties of the rp_link_rx assertions listed above (restated in
the harness, because the proof's reader takes no concurrent assertion), that a forward carries the header that
arrived in its slot, and that a packet that goes on requests its forward within F + 3 cycles, the bound above
with the harness's grant wait. It took 79 seconds. ``link_cover`` (``make formal-link_cover``) reaches a full
buffer at step 12 and the longest forward wait at step 14. The depth covers one filling of the buffer and a few
cycles beyond it, not every state of the unit.

Link throughput
---------------

A packet leaves in F + 1 cycles, and the input side takes one packet every F + 1 cycles into a free row register
when the scratchpad grants at once. An injection needs two credits, so the rate of a tile that injects depends
on the credit loop: from the start of a packet here to the first cycle in which its credit can be spent here
takes F + 8 cycles (header to the neighbour's input 2, decode 2, stream and fill F + 1, grant 1, free and
credit pulse 2, and the registered credit 1). One packet every F + 1 cycles needs ceil((F + 8) / (F + 1)) + 1
slots, which gives B. ``test_throughput`` broadcasts 48 packets from tile 0 on a ring of three with every grant
given. It checks the gaps between the injected packets of tile 0 and between the packets that tile 1 forwards,
after the first four, and that the measured credit loop fits B. The results are given in the following table.

=========== ==== ==== ================ ================ =============== =================================
Build       F    B    Injection gap    Forwarding gap   Credit loop     Measured by
=========== ==== ==== ================ ================ =============== =================================
W64 layout  2    5    3                3                10              ``make test-link-w64_layout-t3``
W32 layout  1    6    2                2                9               ``make test-link-w32_layout-t3``
W64 full    16   3    17               17               24              ``make test-link-w64-t3``
=========== ==== ==== ================ ================ =============== =================================
