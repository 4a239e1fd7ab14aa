==========================================
Redpoll-FHE limb partitioning plan
==========================================

.. sectnum::

Design
======

This document is the plan of limb partitioning across tiles, the last item of the later work. The link, its
exchange protocol and partitioned sets with the limb-wise commands and rescale are built, and are specified in
section Partitioned sets of the interface specification, which decides where the two differ. The other
conversion and key-switching commands are not built on partitioned sets (known issue K52), because the capacity
direction that they need (section `Capacity`_) has open review findings (section `Review findings`_). The
exchange protocol has been model-checked (section `Model checking`_).

One tile holds 8 MiB, which is 16 limbs at N = 2^16 on W64 full. Table 1's larger sets do not fit, so today they
run with the limbs that fit at their own N. With partitioning, T tiles of one chip hold one parameter set
together. Each tile keeps the limbs of its own share of the primes, runs every command on them, and exchanges
over a tile-to-tile link the data that a command needs from the primes of other tiles. The host sees T blocks
and writes the same command sequence to each tile's ring.

The BEHZ int forms and decomposed keys are not partitioned and retire INVALID (SHAPE) on a partitioned set.

Link
====

Each tile gets a link input and a link output of 512-bit flits with valid and a credit return. The tiles form a
unidirectional ring, tile t driving tile (t + 1) mod T, with T up to 64. The TILE register gives the tile's index
and T, and T = 1 leaves the link unused. The ports, the header and the buffer rules are given in section "Tile
link" of ``doc/interface.rst``.

A packet is one header flit and up to one scratchpad row of data flits (16 on the full-size builds). Its header
gives the kind (READY or DATA), the source tile, the destination tile or broadcast, the partition sequence number n
of the command, the exchange index x, a 16-bit tag of the descriptor, a poison bit and the packet's index inside x.

Every input buffer holds two packets. A tile keeps the free slots of its downstream buffer as credits, forwards a
packet when the downstream has one free slot, and injects a packet of its own only when it has two (virtual
cut-through with a bubble), which keeps a unidirectional ring with finite buffers free of deadlock. Forwarded
packets go before injected ones. A broadcast is consumed by every tile but its source and is not forwarded by tile
(source - 1) mod T. A consumed packet never waits on a command, because a READY only adds one to the count of its
source and a DATA goes into rows that its command reserved at issue.

Exchange protocol
=================

The rules of the exchange protocol are those of section "Partitioned sets" of ``doc/interface.rst``. This section
gives the reasons for them.

Every tile runs the same command sequence and derives the same list of exchanges from the descriptor and the set,
so nothing about the list is sent. Every exchange is a broadcast from one tile, and a tile sends its exchanges in
list order and those of its commands in issue order.

A receiver must have reserved the rows of a command before a packet of it arrives, or the packet would wait in the
input buffer and block the ring. Each tile therefore broadcasts one READY at the issue of every command that
exchanges, and a sender holds its packets of a command until it has the READY of that command from every other
tile. Every tile opens the same commands in the same order, so a READY needs neither n nor a status. A tile counts
the READYs of each peer, and the e-th READY of a peer belongs to the command of exchange ordinal e. Commands that
do not exchange take no ordinal, which keeps the counts aligned however many of them run between two that do. A
READY table indexed by n, as first planned, goes stale in that case (CE9, TP21).

A count of six bits per peer is enough. A peer retires a command that exchanges only after every tile has issued
it, and it holds at most 16 commands in flight, so its count runs at most 32 ahead of the oldest send still
waiting. The count is also at most 16 short of what that send needs, because a tile retires a command only after
the READYs of it have arrived from every peer. That holds only if a tile sends its READY of a command ahead of its
own packets of it, which the specification implies by sending the READY at issue but does not state. Both bounds
are checked in the message model at its own size (section `Model checking`_).

A tile that cannot run a command, because it reads a poisoned polynomial or meets an error after issue, still runs
its link side. It sends its READY, sends every packet it still owes poisoned and with no data, and counts the
packets it is owed, because its peers would otherwise wait for ever (TP6, TP7, CE3). A command completes, and its
rows are freed, only once every exchange it receives has arrived, also after an error, so no late packet lands in
rows that a later command owns (TP8, CE5).

A receiver counts exchange x when its last packet has been written. The packets of one exchange arrive in index
order because one tile sends them over one path, and the input buffer writes them in arrival order, so the last
packet written completes the exchange. A poisoned last packet has no data, and it counts when it reaches the head
of the input buffer, after every earlier packet has been written. Counted at a decode behind the head, it would let
the command retire and its rows go to the next command while an earlier packet of the exchange still waits for a
refused write (CE10). A micro-operation that reads exchange x waits until its context has reported x, and the
exchanges of a context are reported in list order.

The input buffer is a queue of packets with no bypass. A packet's context is looked up once, at the decode of its
header, and every row write checks that the context still holds n. A slot of the buffer, and with it its credit, is
freed only when the packet has been written and, if it goes on, forwarded whole, because a credit returned at the
decode lets the upstream tile overrun the buffer behind a stalled write (CE6). The scratchpad arbiter serves the
link within 15 cycles, so a packet that goes on waits behind a stalled write for at most 15 F cycles with F data
flits. A local packet is staged whole before it starts, so it never pauses.

The checks of a command on a partitioned set use the largest share of any tile, so every tile gives the same check
result, and only data errors (MEM_ERROR, ECC_ERROR, poison) can differ between tiles. A tile goes down when its
upstream tile drops its link-up signal or when it finds a protocol error (a DATA with no command n in flight or
with another tag, READYs being unchecked as in TP28), and every command with an exchange outstanding then retires
LINK_ERROR. The whole ring comes down within 2 (T - 1) cycles of register delay, so no tile waits for a packet that
another has discarded (TP10, TP23), and the link stays down until the host enables every tile again with a common
sequence base. HALT_AT stops every tile after the same descriptor (TP11, TP25).

Model checking
==============

The exchange protocol was checked before any of its RTL with two Murphi models (``make model``, outside CI, which
needs the Debian package rumur and compiles each checker with -O2 -mcx16). The message model runs three tiles at
packet level, and the receive model runs the input buffer and output of one tile cycle by cycle. Both follow
section "Partitioned sets" of ``doc/interface.rst``.

In the present models a READY carries no status and is counted per peer. The message model keeps its counts modulo
M = 8 (four times its two contexts, as 64 is four times 16) and sends command e while (count - e - 1) mod M is
below M / 2. Its counts start at 6, as after six commands that exchanged and have retired everywhere, so they wrap
during the run. It gained a fourth command, in which the tile that only received in the third one sends, and it
still runs three local commands between the first two that exchange. The receive model counts the READYs of each
peer in place of the READY table. The message model also sends a tile's packets of a command only after its own
READY of it, and it drops the FAILED status that READY no longer carries.

Each model treats a packet that its state does not expect as an error. The runs of ``make model`` are given in the
following table, one after the other on one core each. A case run checks a copy of a model with one constant set to
a reading that the case found wrong, and it passes only when the checker reports the error of the case.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Checks
   * - ``make model-rp_link_messages``
     - 774,885
     - 3,330,505
     - 133 s
     - three tiles, two contexts, four commands (all-to-all, local, broadcasts with a read between two sends, and one broadcast of the tile that only received before), failures at issue and aborts on any tile: no deadlock, each counted READY belongs to the command of its ordinal, no DATA before the READY of every receiver or outside a context, no retirement before the READYs of every peer, counts at most 2 C ahead of a waiting send and at most C short of it, packets of each exchange in index order with none lost or duplicated, no WAIT passed before its exchange is in, no buffer overflow, exact credits, nothing left on the ring at the end
   * - ``make model-rp_link_receive``
     - 968,104
     - 7,864,232
     - 134 s
     - one tile cycle by cycle (input buffer, decode, READY counts, context lookup, row writes with refused grants, exchange counts, credits, forwarding and injection): no overflow, exact credits, no packet lost or duplicated, no exchange done before all its packets are in, no write into rows no longer reserved, no READY counted for another command, order of the packets that go on, bounded forwarding
   * - ``make model-ce9``
     - 448,357
     - 1,995,706
     - 52 s
     - ``rp_link_messages.m`` with ``TABLE`` true (the READY table of the earlier text), which must fail with DATA sent on the READY of another command
   * - ``make model-ce10``
     - 3,257
     - 16,798
     - 0 s
     - ``rp_link_receive.m`` with ``AHEAD`` true (a header-only last packet counted at its decode behind the head), which must fail with DATA counted before an earlier packet of its exchange

Five more runs were made by hand on copies of the message model. With the ahead bound tightened from 2 C to C the
model still passes with the same 774,885 states, because in a broadcast every peer receives from the waiting
sender and cannot retire that command first. With M = 4, the counterpart of five bits, it passes as well. With
M = 2 it fails after 455,733 states, when a count two short of a send reads as enough and a DATA leaves before the
READY of a receiver. Six bits therefore hold with one bit of margin, which rests on every exchange being a
broadcast and must be checked again if the per-exchange READYs of TP30 come back. Without the rule that a tile
sends its packets of a command after its own READY of it, a receiver retires a command before the READY of its
sender arrives (895,311 states), so the argument for the short side of the bound no longer holds. With that check
and the check of an empty ring at the end taken out, the copy passes with 901,233 states, so the bound itself held
at this size.

The message model leaves out rings of more than three tiles (a broadcast makes at most two hops), contexts used
more than twice, a count that wraps after M commands rather than from its offset, flit timing, reset, ENABLE, going
down, HALT, the tag check beyond the sequence number, the retirement status, aborts after a command's last send,
and a liveness property. Command 1 stands for three local commands. Every rule but the final self-loop moves the
state forward, so its deadlock check stands for the retirement of every command. The receive model leaves out
aborted and failed contexts, the tag check, the send side of the tile, which compares the READY counts, data
values, and packets with some but not all data flits. It takes a bound of 2 refused writes in a row in place of 15.
Its upstream tile may send the READY of n + 2 as soon as the modelled tile has issued n, which is earlier than the
protocol allows, and may mix header-only and full packets of one exchange in any order. Each file gives the same
list and the reasons for its reductions.

The checks found the following cases. CE1 to CE8 came from the earliest models, and CE9 and CE10 from the models
before the present ones. Every case is closed in ``doc/interface.rst``, CE1, CE2 and CE4 because READYs are now
counted and not held in a table. The present models check the rules of section `Exchange protocol`_, and
``make model-ce9`` and ``make model-ce10`` check that the readings of CE9 and CE10 still fail. None of the cases is
a test yet.

==== =============================================================================================================
No.  Case
==== =============================================================================================================
CE1  A FAILED tile that expects nothing retires at once, and a peer's READY then arrives for a retired command.
CE2  A FAILED tile retires, runs ahead, and its READY of n + 2 overwrites the entry of its FAILED READY of n.
CE3  A FAILED broadcast source sends no READY and no packet, and both receivers wait for ever on an empty ring.
CE4  With READY entries cleared at retirement, a peer that retires n and n + 1 overwrites an entry still held.
CE5  An aborted command retires before a peer's packet arrives, which then finds no context.
CE6  A credit returned at the decode of a header lets the upstream tile overflow the buffer behind a stalled write.
CE7  A packet counted at its header completes a command whose context is reissued before the packet's rows land.
CE8  Without the bubble rule and forwarding priority, an all-to-all exchange fills every buffer with two-hop
     packets and the ring stops.
CE9  READY entries that are kept and tell n from n - 16 by one more bit of n go stale when a command does not
     exchange. Tile 0 retires n and three local commands, issues n + 4 (n + 32 with 16 entries), finds the kept
     READYs of n in its entries with a matching bit, and sends DATA of n + 4 before either peer has issued n + 4,
     which is a protocol error at both. Storing all 16 bits of n only moves the alias to 2^16 commands. Closed by
     READY counts per exchange ordinal, which local commands do not advance.
CE10 A decoder that takes the header behind the head at once counts an exchange whose last packet is header-only
     while an earlier packet of it still waits for refused writes, so the command can retire and its rows go to
     the next command before that write lands. Closed by counting such a packet at the head of the input buffer,
     after every earlier packet has been written.
==== =============================================================================================================

With either the bubble rule or forwarding priority alone the earlier message model passed (1,182,852 states in
112 s without the bubble rule, 666,671 in 65 s without the priority), and without both it deadlocked after 232,148
states (CE8). These three runs were made by hand on copies of that model and were not repeated on the present
one. The plan keeps both rules, so the ring stays free of deadlock if the RTL lets an injection go while a blocked
forward waits.

Partitioned sets and handles
============================

The basis table of a partitioned set gives T and each tile's share of the Q primes and of the P primes as
ranges of prime indices. Every tile loads the whole table. A handle on tile t holds the limbs of its own primes
below its level (and its own P primes with extension P) in prime order, and its memory image holds the same
limbs. A key digit lies inside one tile's Q share.

Commands
========

The limb-wise commands (load, store, ntt, intt, add, sub, mul, mac) run on own limbs with no exchange. The
exchanges of the other commands are given in the following table.

=============== ==================================================================================================
Command         Exchange
=============== ==================================================================================================
rescale         the owner of q_{l-1} broadcasts that limb in the coefficient domain, once per dropped prime
moddown         each owner of P primes broadcasts its P limbs in the coefficient domain
modup           partial sums reduced along the ring: each tile adds its fraction sum and its residues of the P
                targets to those of the tile before it and passes them on to the owners of the targets
tqscale         the partial sums of modup with its omega and theta terms, then a broadcast of the scaled P limbs
ksw, auto       the owner of each digit broadcasts the digit's limbs, and each owner of P primes broadcasts its
                coefficient-domain P sums of both halves for the ModDown
hoist, hrot     as ksw
=============== ==================================================================================================

A partial fraction sum is sent exactly as its 128 fraction bits, and its integer part is folded into the tile's
residue of each target, so the owner's sum equals the one-tile sum and the result is bit-identical to one tile,
inside the guard band too. A partial takes 2 + n_b words per coefficient in W64 and 4 + n_b in W32, for n_b
targets.

Capacity
========

The working set of a command decides how many tiles a set needs (finding TP13). With the exchanges of section
`Commands`_ every tile keeps the P sums of both halves of a ksw, its window and the received digit rows, so at
N = 2^16 a ksw of 32 Q and 4 P primes does not fit a 16-limb tile at any T. The direction below removes the
repeated part by giving the P primes a tile of their own. It has not been reviewed, and only rescale and the
limb-wise commands are built (section `Design`_).

* Q tiles hold the Q shares, and one P tile holds the k P primes and no Q prime (an empty Q share, which the
  share words of the table allow).
* The P tile runs the P positions of every inner product, and at the end of a ksw, moddown or tqscale it
  extends its P sums to the primes of one Q tile at a time into one of two output regions and sends those rows
  to that tile while it extends the next tile's. No tile then holds a whole extension.
* A digit's owner broadcasts the digit's alpha limbs. Each Q tile raises it into its own primes, and the P tile
  raises it into one P prime at a time.

The working set of each command beyond its operand handles is given in the following table, in limbs of N, for
c polynomials, l_t own Q limbs below the level on a Q tile (l' the largest share), k P primes, d dropped primes
and digits of alpha primes. The operand handles take c l_t limbs per handle on a Q tile and c k on the P tile
for a handle with extension P.

=============== ============================================= ============================================
Command         Q tile                                        P tile
=============== ============================================= ============================================
limb-wise       none                                          none
rescale         scratch c (l' + d - 1), received d c          none
moddown         received c l_t, scratch c l_t                 INTT copy c k, output 2 c l'
modup           own partial and received partial, each        received partial (2 + k) c, result c k
                (2 + k) c in W64 and (4 + k) c in W32
tqscale         as modup, and received scaled P limbs c k     as modup, and the scaled P limbs c k
ksw, auto       copy l_t, raised digit l_t, received digit    received digit alpha, raised limb 1,
                alpha, accumulators 2 l_t, window 2,          accumulators 2 k, window 2, output 2 l'
                received extension 2 l_t, auto copy c l_t
hoist           raised digits dnum l_t, copy l_t,             raised digits dnum k, received digit alpha
                received digit alpha
hrot            as ksw, with the raised digits of its hoist   as ksw
=============== ============================================= ============================================

At N = 2^16 on W64 full a tile holds 16 limbs. A ksw of the Table 1 set with 30 Q and 4 P primes then fits with
l_t = 1 and alpha = 1 on 30 Q tiles (source and destination of c = 2 take 4 limbs and the working set 9, 13 in
all) and one P tile (accumulators 8, raised limb 1, received digit 1, window 2, output 2, 14 in all), 31 tiles
with dnum = 30. A rescale of that set at c = 2 and d = 1 takes 2 l' limbs for each of its source, destination
and scratch and 2 received limbs, 6 l' + 2 in all, which fits at l' = 2 (15 Q tiles). At N = 2^15 (32 limbs) a
ksw fits with l_t = 2 and alpha <= 2 (24 limbs), and at N = 2^14 (64 limbs) with l_t = 6 and alpha <= 2 (64
limbs). The tile index then needs six bits, which the header and TILE give. The modup and tqscale partials need
the fold of section `Commands`_ and a conversion operation that adds a received partial to the tile's own, which
does not exist yet.

Review findings
===============

The plan was reviewed from the requirements and the specifications of ordering, checks and key switching, with
no RTL, by one reviewer on the link and the protocol and one on arithmetic and budgets, who checked the
arithmetic in big integers, which gave the rows TP1 to TP18. Every fix of those is part of the text above except
TP13. A second review of the same kind, of the capacity direction and of the specification of the built part
(section Partitioned sets of the interface specification), gave the rows TP19 to TP39. The fixes of TP19 to
TP29 are in the specification, and TP30 to TP38 are open and bound the commands that are not built. The findings
and their tests are rows TP1 to TP39 of the design review document.
