==========================================
Redpoll-FHE interface specification
==========================================

.. sectnum::

Design
======

Redpoll-FHE executes RNS polynomial commands on ciphertexts held in an on-chip scratchpad. The host writes
64-byte descriptors into a command ring in memory and advances a producer count. The engine fetches the
descriptors over the ``ct`` port, checks them, orders them against the commands already running, and runs
them on its units. Each command retires in ring order with a 16-byte completion record.

Every result of a command equals the result of running the ring's commands one at a time, in ring order,
with the arithmetic of section `Arithmetic`_. Commands overlap only where that cannot be observed. The one
stated exception is the guard band of the quotient estimate (section `Basis conversion and scaling`_).

Ports
=====

The block has one clock and one active-low asynchronous reset. The bus ports use request and response structs
given as type parameters of ``rp_top``. The defaults are ``rp_pkg::rp_axi_req_t``, ``rp_axi_rsp_t``,
``rp_axil_req_t`` and ``rp_axil_rsp_t``, whose fields carry the AXI signal of the same name.

The ports are listed in the table below.

===================== ============================= ==============================================================
Port                  Kind                          Use
===================== ============================= ==============================================================
``clk_i``             clock                         360 MHz
``rst_ni``            reset, active low             asynchronous assertion, deasserted synchronously by the system
``csr_req_i``         AXI4-Lite subordinate, 32 bit registers (12-bit address)
``csr_rsp_o``
``ct_req_o``          AXI4 manager, 512 bit         descriptors, completion records, ciphertext images
``ct_rsp_i``
``key_req_o``         AXI4 manager, 512 bit         parameter-set tables, key records, digit tables, key images
``key_rsp_i``
``irq_o``             level, active high            interrupt
``link_rx_i``         tile link input               flits from the upstream tile (section `Tile link`_)
``link_rx_credit_o``
``link_tx_o``         tile link output              flits to the downstream tile
``link_tx_credit_i``
===================== ============================= ==============================================================

Both managers use 64-bit addresses, 4-bit IDs, INCR bursts of 64-byte beats (AxSIZE = 6) and bursts of at most
16 beats. No burst crosses a 4 KiB boundary. The ``ct`` manager keeps at most 32 reads outstanding and the
``key`` manager at most 34 (section `Key port reads`_). Each keeps at most 40 write bursts outstanding and
holds RREADY and BREADY high from the first clock edge after reset. Read data of one ID is expected in order. The IDs are 0 for
ciphertext images and streamed key halves, 1 for descriptors and completion records, 2 for parameter-set
tables, digit-constant tables and conversion tables, and 3 for key records. Tables and key records are read
over ``key``. AxCACHE is 0011 and AxPROT is 000. Any RRESP or BRESP other than OKAY is an error
(section `Errors and poison`_).

The AXI4-Lite port takes one read and one write at a time, answers every access with OKAY, and returns 0 for
an address that holds no register. Byte strobes select the bytes written.

Key port reads
--------------

The ``key`` port keeps up to 34 reads outstanding, shared by the key-stream loads, the table reads and the
key-record reads. The table reads and the key-record reads each have a reserve of reads that the others never
take, and these reserves are held on top of the 32 reads of the key stream. A requester may take a read whenever
the reads left free after it still cover the unused reserves of the others. A read counts against its requester
from its address handshake until its last beat. The reserves are given in the following table.

=================== ==== ===========================================================================
Requester           ID   Reserved reads
=================== ==== ===========================================================================
Key-stream loads    0    none
Table reads         2    1
Key-record reads    3    1, and 24 while a record read waits for its address or more than one is held
=================== ==== ===========================================================================

A key stream alone therefore holds at most 32 reads. While the record reserve is 24, the stream and the table
reads take a read only when the free reads exceed the unused part of that reserve, so the reads that return go
to the record reads first and a run of record reads finds the reads it needs free. The stream and the table
reads are slowed for as long as a record read waits or more than one is held.

The requesters that may take a read are served in turn, starting after the last one served. Read data of each
requester returns in the order of its requests, and the data of different requesters are not ordered against
each other, so a record read can finish before an earlier table read. The ``ct`` port has no reserves: its
loads and descriptor reads share all 32 reads and are served in turn.

Builds and configurations
=========================

Two builds share the RTL through the configuration struct ``rp_cfg_t``. Each build has a full-size and a
layout-size configuration, listed in the following table.

=================== ================ ================ ================ ================
Field               W64 full         W32 full         W64 layout       W32 layout
=================== ================ ================ ================ ================
Coefficient word    64 bit           32 bit           64 bit           32 bit
Primes              20 to 60 bit     20 to 31 bit     20 to 60 bit     20 to 31 bit
Lanes               64               128              8                8
Banks               64               64               8                4
Scratchpad rows     8,192            8,192            2,048            4,096
Scratchpad size     8 MiB            8 MiB            256 KiB          256 KiB
Largest N           2^16             2^16             2^12             2^12
Primes per set      64               64               16               16
Resident sets       8                8                8                8
rescale             built            not built        built            not built
SHAKE128 cores      6                6                6                6
=================== ================ ================ ================ ================

A scratchpad row holds 2 x lanes coefficients. R denotes 2^64 in the W64 build and 2^32 in the W32 build.
The ring dimension N ranges over 2^10 to the largest N of the configuration.

Registers
=========

All registers are 32 bits wide. Reset values are 0 unless the table says otherwise. RW registers read back
what was written, W1C bits clear where a 1 is written, and W1S bits act where a 1 is written and read as 0.
A 64-bit counter is read as LO then HI; reading LO latches the HI half that the next read of HI returns.

The register map is given in the following table.

======== =================== ====== ================================================================================
Offset   Name                Access Fields
======== =================== ====== ================================================================================
0x000    ID                  RO     0x52504648
0x004    VERSION             RO     0x00010300
0x008    BUILD               RO     [7:0] word bits, [15:8] lanes, [23:16] banks, [28:24] log2 largest N,
                                    [31] rescale built
0x00C    GEOMETRY            RO     [15:0] scratchpad rows, [23:16] primes per set, [27:24] resident sets
0x010    CTRL                RW     [0] ENABLE, [1] HALT, [2] RESUME (W1S), [3] HALT_AT
0x014    STATUS              RO     [0] IDLE, [1] FETCH_ERROR, [2] BUSY (a context in flight), [3] DRAINED,
                                    [12:8] contexts in flight
0x018    CMD_BASE_LO         RW     command ring base [31:6]; [5:0] read 0
0x01C    CMD_BASE_HI         RW     command ring base [63:32]
0x020    CMD_SIZE            RW     [4:0] log2 of the ring entries; values below 4 act as 4, above 16 as 16
0x024    CMD_PROD            RW     descriptors produced (free-running count)
0x028    RETIRED             RO     commands retired (free-running count)
0x02C    FETCH_ERR_INDEX     RO     count of the descriptor whose fetch failed
0x030    CPL_BASE_LO         RW     completion ring base [31:4]; [3:0] read 0
0x034    CPL_BASE_HI         RW     completion ring base [63:32]
0x040    IRQ_STATUS          W1C    [0] THRESHOLD, [1] ERROR, [2] DRAINED, [3] LINK
0x044    IRQ_ENABLE          RW     [3:0] one enable per IRQ_STATUS bit
0x048    IRQ_THRESH          RW     [15:0] retirements per THRESHOLD event; 0 disables the source
0x050    ECC_CORR            RO     corrected scratchpad accesses (saturating); a write clears it
0x054    ECC_UNCORR          RO     uncorrectable scratchpad accesses (saturating); a write clears it
0x058    ECC_INJECT          RW     [0] ARM_SINGLE, [1] ARM_DOUBLE, [13:8] BANK; the arm bits clear when used
0x060    TIME_LO             RO     cycles since reset, low half
0x064    TIME_HI             RO     cycles since reset, high half
0x068    PERF_CTRL           W1S    [0] CLEAR: every PERF counter below returns to 0
0x070    PERF_CYCLES_LO/HI   RO     cycles (0x070, 0x074)
0x078    PERF_LANE_BUSY      RO     cycles in which the lanes took an operation (0x078, 0x07C)
0x080    PERF_BFLY           RO     cycles in which every lane took a butterfly (0x080, 0x084)
0x088    PERF_NTT_BUSY       RO     cycles with a transform in progress (0x088, 0x08C)
0x090    PERF_EW_BUSY        RO     cycles with an element-wise operation in progress (0x090, 0x094)
0x098    PERF_DMA_CT_BUSY    RO     cycles in which a transfer on ``ct`` is requested or outstanding (0x098, 0x09C)
0x0A0    PERF_DMA_KEY_BUSY   RO     cycles in which a transfer on ``key`` is requested or outstanding (0x0A0, 0x0A4)
0x0A8    PERF_BCONV_BUSY     RO     cycles with a basis conversion in progress (0x0A8, 0x0AC)
0x0B0    PERF_AUTO_BUSY      RO     cycles with an automorphism in progress (0x0B0, 0x0B4)
0x0B8    PERF_PRNG_BUSY      RO     cycles with a key stream being regenerated (0x0B8, 0x0BC)
0x0C0    SET_VALID           RO     [7:0] one bit per resident parameter set
0x0E0    SET_INFO[s]         RO     at 0x0E0 + 4s: [4:0] log2 N, [15:8] Q primes, [23:16] P primes, [31:24] A primes
0x100    TILE                RW     [5:0] INDEX, [14:8] COUNT; writes are taken only while LINK_CTRL.ENABLE is 0
0x104    LINK_CTRL           RW     [0] ENABLE
0x108    LINK_STATUS         RO/W1C [0] UP (RO), [1] DOWN (W1C), [2] PROTOCOL (W1C)
0x10C    SEQ_BASE            RW     [15:0] partition sequence number of the first command after ENABLE is set
0x110    SEQ_NEXT            RO     [15:0] partition sequence number of the next descriptor to issue
0x114    HALT_AT             RW     descriptor count ahead of which CTRL.HALT_AT stops the fetch
0x118    PERF_LINK_BUSY      RO     cycles in which a flit leaves on ``link_tx_o`` (0x118, 0x11C)
======== =================== ====== ================================================================================

SET_INFO[s] is defined only while SET_VALID[s] is 1. While the set is not resident it keeps an earlier value
(after a failed basis, the header of that basis or of an earlier one), so software reads SET_VALID first.

ECC_INJECT acts on the next scratchpad row write. ARM_SINGLE flips data bit 0, and ARM_DOUBLE bits 0 and 1, of the
first codeword of the word that the write puts in bank BANK. The word keeps the error until it is written again,
and every read of it counts in ECC_CORR or ECC_UNCORR.

CMD_BASE, CMD_SIZE and CPL_BASE take writes only while ENABLE is 0; a write while ENABLE is 1 is ignored.
A write of RESUME while FETCH_ERROR is 0 has no effect. IRQ_STATUS bits that are set and cleared in the same
cycle stay set. The C header ``sw/rp_regs.h`` carries the same map.

Command ring
============

Descriptor n (n counts from 0 after reset) is read from CMD_BASE + 64 (n mod 2^CMD_SIZE). The engine fetches
descriptors n < CMD_PROD while ENABLE is 1 and HALT is 0, up to 16 ahead of the oldest command that has not
retired. While HALT is set or ENABLE is 0 no descriptor read is requested, but a read requested before can
still start, and STATUS.IDLE waits for it. The host may rewrite entry n once RETIRED > n.

When command n retires, its completion record is written to CPL_BASE + 16 (n mod 2^CMD_SIZE) with a 16-byte
write (byte strobes on one beat), and RETIRED becomes n + 1 after that write has been acknowledged. A record
that is visible to the host therefore always matches RETIRED.

The completion record is given in the following table (little-endian words).

=========== ========== ============================================================================
Word        Bits       Field
=========== ========== ============================================================================
0           [31:0]     sequence number n
0           [39:32]    opcode
0           [47:40]    status
0           [55:48]    detail: invalid reason, or 0
0           [63:56]    destination handle (bits [5:0] of dst)
1           [31:0]     start cycle (TIME[31:0] when the command issued)
1           [63:32]    retire cycle (TIME[31:0] when the command retired)
=========== ========== ============================================================================

The status codes are given in the following table.

====== =============== ======================================================================================
Code   Name            Meaning
====== =============== ======================================================================================
0x00   OK              the command ran and its results are valid
0x01   INVALID         a check of section `Commands`_ failed; no operation ran; the detail byte gives the reason
0x02   MEM_ERROR       an AXI read or write of the command returned an error
0x03   ECC_ERROR       the command read an uncorrectable scratchpad word
0x04   POISONED        a polynomial that the command reads is poisoned; no operation ran
0x05   UNSUPPORTED     the command is valid but its units are not part of this release
0x06   LINK_ERROR      an exchange of the command was lost because the link went down, or a packet did not
                       match the command (section `Exchanges`_)
====== =============== ======================================================================================

The invalid reasons are given in the following table.

====== ============ ===============================================================================================
Code   Name         Cause
====== ============ ===============================================================================================
0x01   OPCODE       opcode not defined
0x02   HANDLE       a source or mutated destination handle is not resident
0x03   SET          parameter set not resident, or a table header out of range
0x04   LEVEL        level 0 or above the set's Q primes, polynomial count 0, or more primes than the build holds
0x05   REGION       a created region does not fit in the scratchpad
0x06   DOMAIN       an operand is in the wrong domain
0x07   SHAPE        operands differ in set, level, extension or polynomial count, a selected polynomial is absent,
                    or a handle's extension does not suit the command
0x08   DNUM         dnum or tprimes differs from the key's, or a key record is malformed or of a kind the command does not take
0x09   T            t differs from the set's plaintext modulus
0x0A   BUILD        the command is not part of this build (rescale in W32)
0x0B   ALIGN        a memory address is not a multiple of 64
0x0C   WINDOW       g or w out of range (section `Key switching`_)
0x0D   AUTO_K       k even or not below 2N
0x0E   OVERLAP      a destination or scratch region overlaps a source region in a way the command does not allow
0x0F   EXP          e of modup int outside 16 to 32
====== ============ ===============================================================================================

Commands
========

Descriptor fields
-----------------

Every descriptor is 64 bytes, read as eight little-endian 64-bit words. Fields that a command does not use
are ignored. Bits that the table does not list are reserved and must be written as 0, because a later version
can give them a use (the drop field of rescale is new in version 0x00010100, and a descriptor written for
version 0x00010000 with a nonzero byte there is read as a rescale by that many primes, and the tprimes field of
ksw and auto is new in version 0x00010200). The fields are given in
the following table.

====== ========= ================ ==============================================================================
Word   Bits      Field            Use
====== ========= ================ ==============================================================================
0      [7:0]     opcode           section `Opcodes`_
0      [15:8]    dst              destination handle (0 to 63)
0      [23:16]   src_a            first source handle
0      [31:24]   src_b            second source handle
0      [39:32]   scratch          scratch handle (ksw, auto, modup, moddown, rescale, tqscale, hoist, hrot)
0      [42:40]   set              parameter set (basis, load)
0      [55:48]   level            Q primes of a loaded handle
0      [56]      eval             load: the image is in the evaluation domain
0      [57]      ext[0]           load: extension limbs after the Q primes, with bit 61 (section `Handles`_)
0      [59:58]   polys            load: polynomials, 1 to 3
0      [60]      create           create the destination at dst_row (element-wise, ntt, intt)
0      [61]      ext[1]           load: extension, high bit
0      [62]      int              modup, tqscale: the integer-only form (section `Integer basis extension and scaling`_)
1      [15:0]    dst_row          first scratchpad row of a created destination
1      [31:16]   scratch_row      first scratchpad row of the scratch handle
1      [33:32]   sel_d            destination polynomial: 0 all, k + 1 polynomial k
1      [35:34]   sel_a            polynomial of src_a: 0 all, k + 1 polynomial k
1      [37:36]   sel_b            polynomial of src_b: 0 all, k + 1 polynomial k
1      [55:48]   dnum             ksw, auto, hoist: digits of the key
2      [63:0]    addr             load, store: image; basis: table; ksw, auto, hoist, hrot: key record;
                                  modup, tqscale int: conversion table
3      [7:0]     group            ksw, auto, hrot: digit-group size g
3      [15:8]    window           ksw, auto, hrot: key window w in limb-digits
3      [23:16]   e                modup int: exponent of the input-side modulus 2^e, 16 to 32
3      [31:24]   drop             rescale: Q primes d that the command drops, 0 taken as 1
3      [31:24]   tprimes          ksw, auto: T primes r' of a decomposed key, 0 for a hybrid key
3      [63:32]   k                auto, hrot: exponent
4      [63:0]    t                tqscale: plaintext modulus
====== ========= ================ ==============================================================================

Handle and dst fields use bits [5:0]; bits [7:6] are ignored.

Opcodes
-------

The opcodes are given in the following table.

====== =========== ===========================================================================================
Code   Command     Action
====== =========== ===========================================================================================
0x01   basis       load parameter set ``set`` from the table at ``addr``
0x02   load        read handle ``dst`` from memory at ``addr``
0x03   store       write handle ``src_a`` to memory at ``addr``
0x04   ntt         forward transform of every limb of ``src_a`` into ``dst``
0x05   intt        inverse transform of every limb of ``src_a`` into ``dst``
0x06   add         dst = a + b
0x07   sub         dst = a - b
0x08   mul         dst = a b (evaluation domain)
0x09   mac         dst = dst + a b (evaluation domain)
0x0A   ksw         hybrid key switching of ``src_a`` into ``dst``
0x0B   auto        X to X^k on ``src_a``, then key switching, into ``dst``
0x0C   rescale     CKKS rescaling of ``src_a`` by its last d Q primes into ``dst`` (W64 only)
0x0D   tqscale     BFV scaling by t/q of ``src_a`` (Q and P) into ``dst`` (Q)
0x0E   modup       basis extension of ``src_a`` from Q to Q and P into ``dst``
0x0F   moddown     round(x / P) of ``src_a`` from Q and P to Q into ``dst``
0x10   fence       no later command issues until every earlier command has retired
0x12   hoist       ModUp of the last polynomial of ``src_a`` into the raised handle ``dst``
0x13   hrot        X to X^k on ``src_a`` with the raised handle ``src_b``, then key switching, into ``dst``
====== =========== ===========================================================================================

Handles
-------

A handle (0 to 63) names a polynomial vector in the scratchpad. It has a parameter set, a level l (Q primes
q_0 to q_{l-1}), an extension, a domain (coefficient or evaluation), a polynomial count of 1 to 3, a base row,
and one poison bit per polynomial. After reset no handle is resident.

The extension names the limbs that follow the Q primes. It is given in a load descriptor as ext = {bit 61,
bit 57} of word 0, and the other commands set it as their sections state.

=== ========= ==================================================================== ================
ext Name      Limbs after q_0 .. q_{l-1}                                           Limbs L
=== ========= ==================================================================== ================
0   none      none                                                                 l
1   P         the set's P primes p_0 .. p_{k-1}, prime indices Q to Q + k - 1       l + k
2   A         the set's auxiliary primes a_0 .. a_{k_a-1}, prime indices Q + k on   l + k_a
=== ========= ==================================================================== ================

Code 3 is not an extension. Bit 57 alone is the P flag of a load, so a host that uses no auxiliary base leaves
bit 61 at 0. The auxiliary base is given in section `Integer basis
extension and scaling`_.

The handle's limbs are its Q primes in order, followed by its extension limbs, so a handle has L limbs as given
in the table above. Limb j of polynomial i occupies rp_rows_per_limb = N / (2 x lanes) rows from
base + (i L + j) N / (2 x lanes). The region of a handle is polys x L x N / (2 x lanes) rows, and a created
region must end at or below the scratchpad's last row (INVALID, REGION). Overlapping regions are allowed and are
ordered (section `Ordering`_), so the host may reuse rows freely. A handle whose rows a command under another
handle has written holds the words written there. Where they are residues of another prime, the results of
commands that read them are undefined.

The raised handle that hoist creates is a handle of another kind, with its own layout and rules (section
`Raised handle`_).

The memory image of a handle is polynomial-major, then limb, then coefficient. A coefficient takes 8 bytes
(W64) or 4 bytes (W32), little-endian, canonical in [0, q). Limb j of polynomial i starts at
addr + (i L + j) N w, with w the coefficient bytes, for every extension. Coefficient-domain images are in natural order.
Evaluation-domain images hold element n of the in-place transform of section `Arithmetic`_ at position n.

Command checks and effects
--------------------------

The checks below run in the order written; the first that fails sets the detail byte. "Resident" means the
handle is valid, "mutated" means a destination that is read or kept.

basis
  addr must be a multiple of 64 (ALIGN). The set becomes not resident at once. The table is read (section
  `Parameter-set table`_). A header with log2 N outside 10 to the largest N, no Q prime, exactly one auxiliary prime,
  or more than the build's primes per set in Q + k + k_a retires INVALID (SET) and leaves the set not resident; a read error retires MEM_ERROR
  and leaves it not resident. The whole table is read, so a read error in any of its words, the unused ones
  included, retires MEM_ERROR, and MEM_ERROR is reported when the table has both a read error and a bad header.
  Handles keep their set number and are not changed. The host must not run a basis on a set that live handles
  use; their data is then interpreted with the new table.

load
  The set must be resident (SET); 1 <= level <= Q primes and 1 <= polys <= 3 (LEVEL); ext one of 0, 1 and 2,
  and ext = 2 only on a set with an auxiliary base (SHAPE); addr a multiple of 64 (ALIGN); the region from dst_row must fit (REGION). The handle dst is created with these fields and its image
  is read. On OK every polynomial's poison bit clears. On MEM_ERROR or ECC_ERROR every polynomial of dst is
  poisoned.

store
  src_a resident (HANDLE); addr a multiple of 64 (ALIGN). If any polynomial of src_a is poisoned the command
  retires POISONED and writes nothing. Otherwise the whole image is written. A write-response error retires
  MEM_ERROR and the handle stays as it was.

ntt, intt
  src_a resident (HANDLE); ntt needs the coefficient domain and intt the evaluation domain (DOMAIN). If
  dst = src_a the transform is in place. Otherwise create must be 1 and dst is created with the shape of src_a at
  dst_row (REGION), or create is 0 and dst must be resident with the same set, level, extension and polynomial count
  (SHAPE), keeping its rows. Last, the destination rows must either equal the rows of src_a or not overlap them
  (OVERLAP). Every limb of every polynomial is transformed with its own prime. The destination takes the
  result's domain also when the command retires POISONED.

add, sub, mul, mac
  src_a and src_b resident (HANDLE). They must agree in set, level and extension (SHAPE) and in domain (DOMAIN);
  mul and mac need the evaluation domain (DOMAIN). The polynomial count c is the count of the operands whose
  selector is 0; those operands must agree (SHAPE); if both selectors are nonzero, c = 1. A selector k + 1
  needs polynomial k to exist (SHAPE); an operand with selector 0 and c = 1 uses its polynomial 0.
  For the destination: with create = 1 (not allowed for mac, SHAPE), dst is created with the operands' set, level,
  extension and domain, c polynomials (sel_d must be 0, SHAPE), at dst_row (REGION). With create = 0, dst must be
  resident with the same set, level, extension and domain (HANDLE, SHAPE, DOMAIN); sel_d = 0 needs exactly c
  polynomials, sel_d = k + 1 needs c = 1 and polynomial k to exist (SHAPE). mac reads the destination
  polynomials it writes. Last, the rows written must either equal the rows of each operand or not overlap
  them (OVERLAP), so an exact in-place operation is legal and a shifted one is not. The rows of an operand are
  those of the polynomials its selector names.

fence
  Always valid. Retires OK when every earlier command has retired.

modup, moddown, rescale, tqscale
  src_a resident (HANDLE). rescale in the W32 build is INVALID (BUILD). Then, by command:

  * modup: src_a with extension none on a set with at least one P prime (SHAPE); addr a multiple of 64 (ALIGN).
  * moddown: src_a with extension P on a set with at least one P prime (SHAPE).
  * rescale: src_a with extension none (SHAPE) and level at least d + 1 (LEVEL), d the drop field with 0
    taken as 1.
  * tqscale: t equal to the set's t (T); src_a with extension P on a set with at least one P prime (SHAPE), and
    level equal to the set's Q primes (LEVEL).

  These are the checks of the forms with int = 0. The int forms have the checks of section `Integer basis
  extension and scaling`_, and int = 1 on any other opcode retires INVALID (OPCODE).

  dst is always created at dst_row (the create bit is ignored) with the set, domain and polynomial count of
  src_a and the level and extension of the result: modup l and P, moddown l, rescale l - d and tqscale Q, the
  last three with extension none. Its region must fit (REGION), and so must the scratch region of section
  `Basis conversion and scaling`_ at scratch_row (REGION). The dst region must not overlap the src_a region,
  and a scratch region must overlap neither of them, and its handle must differ from src_a and dst (OVERLAP).
  When the command needs no scratch rows, scratch and scratch_row are ignored. Otherwise the scratch handle is
  not resident after the command, whatever its status other than INVALID. The output keeps the domain of the
  input; an evaluation-domain input is transformed inside the command.

ksw, auto
  The checks of section `Checks <Key switching checks_>`_ under `Key switching`_, and for a decomposed key
  those of section `Decomposed key checks`_.

hoist, hrot
  The checks of section `Hoisted rotations`_, which also gives the checks that every other command makes
  on a raised handle.

Poison
  After its checks pass, a command that reads a poisoned polynomial (a selected operand polynomial, or for mac a
  destination polynomial it reads) retires POISONED without running, and every polynomial that it would write is
  poisoned. A command that retires INVALID or UNSUPPORTED poisons every polynomial of dst if dst is resident and
  is a destination of that opcode. A polynomial's poison bit clears only when a command rewrites that whole
  polynomial and retires OK. An in-place transform that issued while the transform writing its source was in
  flight can have written part of its rows before that transform failed. It retires POISONED all the same, and
  its rows, which are poisoned, hold undefined values.

Ordering
--------

Commands issue in ring order and retire in ring order. A command is in flight from its issue until every
micro-operation it emitted has completed. It then frees its context and waits to retire, and its effect on the
poison bits of the handles is applied at that point. A command issues when a context is free (16 in flight, of
which at most 8 run on the conversion array) and it conflicts with no command in flight. A transform may also issue while conflicting transforms are in
flight, because the transform engine runs them in ring order. Its start cycle can then precede the retirement
of the transform whose result it reads. Two commands conflict when:

* they name a common handle (source, destination or scratch) and at least one of them writes it;
* the scratchpad rows that one writes overlap rows that the other reads or writes, whatever the handles;
* one is a load and the other a store (or both are stores) with overlapping memory ranges;
* one is a basis and the other uses the same parameter set;
* either is a fence (a fence waits for all earlier commands, and all later ones wait for it).

A command that retires INVALID, POISONED or UNSUPPORTED still takes its place in this order. Consequently every
result equals in-order execution. The order between a command's memory traffic and descriptor fetches or
completion records is free; the host must not place images over the rings. The order between a store and the
read of a parameter-set table, a conversion table, a key record, a streamed key half, a decomposed key image,
a digit-constant table or a group-constant table in the same memory is also free, so the host must separate such a pair with a fence.

Between issue and retirement, commands that do not conflict may run in any order. Loads and stores are expanded
apart from the other commands, so their traffic on the ciphertext port can start while an earlier ksw, auto or
basis conversion is still running. A transform, element-wise command or basis that issues behind a ksw or auto
also starts before the key switch has finished, while it reads its key record or runs its program. The lane
work of a transform or element-wise command does not queue behind the lane work of a ksw, auto or basis
conversion issued before it, except for up to three transforms of that conversion or key switch that the
transform engine has already taken. The lanes alternate between the two, one limb operation at a time, while
both are ready and use the transform engine or both use the element-wise sequencer. Between a transform and an
element-wise operation the lanes change over once the operations already started have finished, when the
running kind of work runs out or after the other kind has waited 2,048 cycles. Other shared units (the table
reader, the conversion array, a DMA port) take work in the order in which it reached them.

A command on a resident parameter set never waits for another set to be loaded or used, except where the two
commands share a unit (the table reader of basis and modup, the conversion array, the lanes, a DMA port). When
two commands on different resident
sets follow each other and use different units, the second starts within 64 cycles of the first. When they
share a unit, the second begins on that unit within 64 cycles of the first finishing there, which the tests
measure as retire(B) - retire(A) - d(B) <= 64, where d(B) is B's start-to-retire time when run alone.

Parameter-set table
===================

The table of a parameter set is 8,192 little-endian 64-bit words (64 KiB), 64-byte aligned. The host computes
every word. Prime index i counts the Q primes from 0, then the P primes and then the auxiliary primes, so P prime
j has index Q + j and auxiliary prime j has index Q + k + j. The
word offsets are given in the following table; words not listed are reserved and read as don't-care.

=========================== ========================================================================================
Word offset                 Content
=========================== ========================================================================================
0                           [4:0] log2 N, [15:8] Q primes, [23:16] P primes, [31:24] auxiliary primes k_a
1                           t, the plaintext modulus (0 if unused)
2, 8 to 23                  tiles and shares of a partitioned set (section `Partitioned parameter sets`_)
64 + i                      prime q_i (NTT-friendly: q_i = 1 mod 2N)
128 + i                     -q_i^-1 mod R
192 + i                     R^2 mod q_i
256 + i                     2^-1 R mod q_i
512 + 32 i + m              psi_i^(2^m) R mod q_i, for m < log2 N (psi_i a primitive 2N-th root of unity mod q_i)
512 + 32 i + 16 + m         psi_i^(-2^m) R mod q_i, for m < log2 N
2560 + 2 i, 2561 + 2 i      rho_i = floor(2^128 / q_i), low word first (every prime, P and A included)
2688 + j                    [(P/p_j)^-1 R]_{p_j}
2752 + i                    [-P R^2]_{q_i}
2816 + i                    [P^-1 R]_{q_i}
2880 + j                    [lambda_j R^2]_{p_j}
2944 + 2 i, 2945 + 2 i      theta'_i, 128-bit two's complement with 127 fraction bits, low word first (Q primes)
3072 + i k + j              [(P/p_j) R^2]_{q_i}
4096 + j Q + i              [omega'_i R^2]_{p_j}
5120 + m (m - 1) / 2 + i    [q_m^-1 R]_{q_i}, for 1 <= m < Q and i < m
=========================== ========================================================================================

Here i indexes the Q primes, j the P primes, Q and k are the set's prime counts, and P is the product of the P
primes. The words from 64 to 2559 and the reciprocals are given for every prime of the set, auxiliary primes
included, so those are transformed and multiplied like the others. The constants from word 2560 on are defined in section `Basis conversion and scaling`_. In the W32 build
every value fits in the low 32 bits of its word, except the two-word values rho_i and theta'_i. The engine
checks only the header; tables with wrong constants give wrong results, not errors.

Scratchpad layout
=================

The layout is internal, but it fixes which rows a handle occupies and is stated here for completeness. A bank
word holds E = 128 / word bits coefficients. Word p = floor(n / E) of a limb holds coefficients pE to pE + E - 1,
coefficient e at bits [e x word bits +: word bits]. With B banks, N2 = max(2^ceil(log2 N / 2), 2 x lanes) and
W2 = N2 / E, word p sits in bank (p mod B) xor (floor(p / W2) mod B) at row limb_row + floor(p / B).

For every N and configuration, each sweep row, each pass-1 column group and each pass-2 row group of the
two-pass transform touches every bank exactly once, so no access pattern of the engine conflicts.

Arithmetic
==========

All coefficients are canonical residues, apart from the words that a command under another handle has written
into a handle's rows (section `Handles`_). Element-wise commands apply, limb by limb with the limb's prime q,
a + b, a - b, a b and d + a b, all mod q.

The forward transform of a limb of length N with prime q is the in-place negacyclic Cooley-Tukey transform with
the twist merged into bit-reversed powers of psi:

.. code-block:: text

   t = N
   for (m = 1; m < N; m = 2m):
       t = t / 2
       for i in 0 .. m-1:
           S = psi^brv(m + i)                       (brv over log2 N bits)
           for j in 2it .. 2it + t - 1:
               U = a[j]; V = a[j + t] S
               a[j] = U + V; a[j + t] = U - V       (mod q)

The inverse transform is the Gentleman-Sande mirror with N^-1 folded in as 1/2 per stage:

.. code-block:: text

   t = 1
   for (m = N; m > 1; m = m / 2):
       h = m / 2; j1 = 0
       for i in 0 .. h-1:
           S = psi^-brv(h + i)
           for j in j1 .. j1 + t - 1:
               U = a[j]; V = a[j + t]
               a[j] = (U + V) / 2; a[j + t] = (U - V) S / 2     (mod q)
           j1 = j1 + 2t
       t = 2t

The inverse undoes the forward transform exactly, and the product of two polynomials in Z_q[X]/(X^N + 1) is the
inverse of the element-wise product of their forward transforms. psi is fixed by the table seeds.

Basis conversion and scaling
============================

The commands modup, moddown, rescale and tqscale change the RNS base of a handle with exact rounding. They follow
the HPS fast basis extension and complex scaling of the survey "Efficient Large-Integer Arithmetic for FHE"
(sections 5.3.2 and 5.5). Each acts coefficient by coefficient on the coefficient-domain polynomial. For an
evaluation-domain handle the result is the forward transform of the result for its inverse transform, limb by
limb, so the output is again in the evaluation domain.

Notation
--------

x_i denotes a coefficient's residue modulo q_i, and x'_j its residue modulo p_j. Q_l is the product of
q_0 to q_{l-1}, P the product of the set's k P primes, and Q the product of all its Q primes. For a modulus M,
the centered representative of a residue class is the one in [-M/2, M/2). A constant written [c R^2]_p is
stored multiplied by R^2 mod p: the engine accumulates products with such constants without reduction and
reduces the sum once, removing the factor R^2. A constant written [c R]_p is a Montgomery-form multiplier.

Fast basis extension
--------------------

The extension of x from a base of primes s_0 to s_{n-1} (product S) to a prime p computes
y_a = [x_a [(S/s_a)^-1]_{s_a}]_{s_a}, the quotient estimate v* defined below, and the residue
[sum_a y_a [S/s_a]_p - v* [S]_p]_p. With v* equal to v = round(sum_a y_a / s_a), the result is the residue of
the centered representative of x modulo S.

The quotient is estimated from 128-bit reciprocals rho_a = floor(2^128 / s_a): T_a = floor(y_a rho_a / 2^64),
U = sum_a T_a and v* = floor((U + 2^63) / 2^64). Each term is low by less than 2^-68 + 2^-64 in units of one,
so over at most 64 terms U / 2^64 is below sum_a y_a / s_a by less than 2^-57, and v* = v whenever the
fractional part of sum_a y_a / s_a lies more than 2^-57 from one half. The guard band of this specification
is wider: a fractional part within 2^-40 of one half. Inside it the extended value may be off by one multiple
of S.

Results
-------

The results of the four commands are given in the following table, for each coefficient with the residues of
the source handle.

=========== ============================================================================================
Command     Result
=========== ============================================================================================
modup       limbs q_0 .. q_{l-1} copied; limb p_j holds [x_c]_{p_j}, x_c the centered representative of x
            modulo Q_l, by fast basis extension from q_0 .. q_{l-1}
moddown     limb q_i (i < l) holds [round(x / P)]_{q_i}, x the value modulo Q_l P
rescale     limb q_i (i < l - d) holds [round(x / (q_{l-d} ... q_{l-1}))]_{q_i}, x the value modulo Q_l
tqscale     limb q_i holds [y]_{q_i}, y the centered representative modulo P of round(t x / Q), x the value
            modulo Q P
=========== ============================================================================================

Each rounding is of a value that is never an integer plus one half, because the moduli are odd, and its
residues do not depend on which representative of x is taken. For tqscale, y = round(t x_c / Q) whenever the
centered representative x_c of x modulo Q P lies strictly between -Q P / (2 t) and Q P / (2 t).

The commands compute these values as follows. Every step is exact except the estimates of fast basis
extension and of the t/q scaling.

* modup extends x from q_0 .. q_{l-1} to each p_j, with the constants of its conversion table (below).
* moddown extends x' = [x]_P from p_0 .. p_{k-1} to each q_i, giving z_i = [z_c]_{q_i} for the centered
  representative z_c of x modulo P, and returns [(x_i - z_i) P^-1]_{q_i}.
* rescale takes y = x_{l-1}, sets v = 1 if 2 y > q_{l-1} and v = 0 otherwise, and returns
  [(x_i - y + v q_{l-1}) q_{l-1}^-1]_{q_i}. This lift of one residue is exact and has no guard band. A rescale
  by d primes repeats the step d times, each on the residues that the step before it returned, so it drops
  q_{l-1}, then q_{l-2}, and so on to q_{l-d}. This is the composite scaling of the survey (section 6.1), whose
  scaling factor is the product of the d primes. Because every prime is odd, rounding after each division
  gives the same integer as one rounding of x by the product, so the result of the table holds with no
  guard band.
* tqscale first computes, in each p_j, y'_j = [sum_i x_i [omega'_i]_{p_j} + lambda_j x'_j + v]_{p_j} with
  v = floor((V + 2^63) / 2^64), V = sum_i floor(Theta_i x_i / 2^63) and Theta_i = theta'_i 2^127 the stored
  two's-complement value. The floors round toward minus infinity. It then extends y' from P to each q_i as
  moddown does.

The t/q constants follow the survey's complex scaling with its composite modulus taken as Q P:
t [(Q P / q_i)^-1]_{q_i} P / q_i = omega'_i + theta'_i with omega'_i an integer and theta'_i in [-1/2, 1/2),
and lambda_j = [t [(Q P / p_j)^-1]_{p_j} (P / p_j)]_{p_j}. The host rounds theta'_i 2^127 to the nearest
integer. Each term of V is then low or high by less than 2^-68 + 2^-64, so v equals round(sum_i theta'_i x_i)
whenever the fractional part of t x / Q lies more than 2^-57 from one half.

The guard band of each command is given in the following table. Outside it the result is exact; inside it,
the result value may be off by one (moddown, and tqscale's first step) or its extension off by one multiple of
the extended base (modup, and tqscale's second step).

=========== ========================================================================================
Command     Coefficients inside the guard band
=========== ========================================================================================
modup       fractional part of x / Q_l, x in [0, Q_l), within 2^-40 of one half
moddown     fractional part of x / P, x in [0, P) the value modulo P, within 2^-40 of one half
rescale     none
tqscale     fractional part of t x / Q within 2^-40 of one half, or y within 2^-40 P of -P/2 or P/2
=========== ========================================================================================

Conversion table
----------------

modup reads the constants of its base Q_l from a conversion table at addr, because they depend on the level.
The command reads the first 256 + l k words, rounded up to whole 64-byte beats, before its conversions start.
A read error retires it MEM_ERROR. The words are given in the following table; the others are reserved.

=========================== ================================================================================
Word offset                 Content
=========================== ================================================================================
64 + s                      [(Q_l/q_s)^-1 R]_{q_s}, for s < l
128 + j                     [-Q_l R^2]_{p_j}, for j < k
256 + j l + s               [(Q_l/q_s) R^2]_{p_j}
=========================== ================================================================================

The other commands take their constants from the parameter-set table (section `Parameter-set table`_): the
reciprocals, the P-to-Q extension constants (the Q_l of moddown uses the first l rows of [(P/p_j) R^2]_{q_i}
and [-P R^2]_{q_i}), [P^-1 R]_{q_i}, [q_m^-1 R]_{q_i} with m = l - 1 - t for step t of rescale, and the t/q
constants.
The extension of a single residue in rescale uses R^2 mod q_i from word 192 + i.

Scratch
-------

The scratch rows that a command needs are given in the following table, in limbs of N / (2 x lanes) rows, for
c polynomials, level l, k P primes, Q primes in the set and d primes dropped by rescale. The region starts at
scratch_row.

=========== ======================== ========================
Command     Coefficient domain       Evaluation domain
=========== ======================== ========================
modup       0                        c l
moddown     c l                      c (k + l)
rescale     c (l + d - 2)            c (l + d - 1)
tqscale     c k                      c (Q + 2 k)
=========== ======================== ========================

Integer basis extension and scaling
===================================

The int forms of modup and tqscale are the integer-only basis extension and scaling of BEHZ (the survey
"Efficient Large-Integer Arithmetic for FHE", sections 5.3.1, 5.4.2 and 5.5). A BFV library that lifts its
ciphertexts with an input-side modulus m~ and a small Montgomery reduction, forms the tensor product in Q and an
auxiliary base, and scales with the fast floor and the Shenoy-Kumaresan step runs each of those steps here bit
for bit. Its relinearization keys stay over Q and its special primes, so relinearization is the ksw of section
`Key switching`_ with the set's P primes. Neither form uses the fixed-point estimate, so neither has a guard
band.

Auxiliary base
--------------

A parameter set may carry k_a >= 2 auxiliary primes a_0 .. a_{k_a-1} after its P primes (header bits [31:24]).
The first k_a - 1 of them form the base B with product B, and the last is the redundant modulus m_sk, so the
auxiliary base is A = B m_sk. k_a = 0 means the set has no auxiliary base, and k_a = 1 is refused by basis
(SET). Q + k + k_a must not exceed the build's primes per set (SET). Auxiliary primes are NTT-friendly and have
every per-prime word of the parameter-set table, so A limbs are loaded, stored, transformed and multiplied like
the others. The input-side modulus m~ = 2^e, 16 <= e <= 32, is given by modup int and is never a limb.

The commands take the extensions given in the following table. Two operands of one command must have the same
extension (SHAPE), as section `Command checks and effects`_ states.

=============================================== ============================================================
Command                                         Extension of its sources
=============================================== ============================================================
load, store, ntt, intt, add, sub, mul, mac      none, P or A; the destination takes the source's extension
modup int                                       none; the destination has extension A
tqscale int                                     A; the destination has extension none
modup, moddown, rescale, tqscale (int = 0)      as in section `Command checks and effects`_, never A
ksw, auto, hoist, hrot                          none, as in their sections
=============================================== ============================================================

Results
-------

For a coefficient with residues x_i of the source, the int forms give the results of the following table.
Q_l is the product of q_0 .. q_{l-1}, Q the product of all Q primes of the set, and a centred representative
modulo M is the one in [-M/2, M/2).

=========== ==================================================================================================
Command     Result
=========== ==================================================================================================
modup int   Q limbs copied. With y_s = [x_s m~ (Q_l/q_s)^-1]_{q_s} in [0, q_s) for s < l,
            c'' = sum_s y_s (Q_l/q_s), r the centred representative of [-c'' Q_l^-1]_{m~} and
            c' = (c'' + r Q_l) / m~, which is exact, auxiliary limb j holds [c']_{a_j}.
tqscale int With y_i = [x_i t (Q/q_i)^-1]_{q_i} in [0, q_i) for i < Q and x'_j the source's auxiliary limb j,
            the fast floor gives e_j = [t Q^-1 x'_j - sum_i y_i q_i^-1]_{a_j} in every auxiliary prime. Then
            z_b = [e_b (B/b)^-1]_b in [0, b) for the primes b of B, Z = sum_b z_b (B/b), alpha the centred
            representative of [(Z - e_sk) B^-1]_{m_sk} with e_sk the e_j of m_sk, and Q limb i holds
            [Z - alpha B]_{q_i}.
=========== ==================================================================================================

Both are integer functions of the source residues, computed exactly. They differ from the HPS results of
section `Basis conversion and scaling`_ by the amounts below.

* modup int. c'' is congruent to x m~ modulo Q_l and lies in [0, l Q_l), and r Q_l lies in [-m~ Q_l / 2,
  m~ Q_l / 2), so c' is congruent to x modulo Q_l and \|c'\| < Q_l (1/2 + l / m~). With x_c the centred
  representative of x modulo Q_l, c' is therefore x_c, x_c + Q_l or x_c - Q_l, where the HPS modup gives x_c.
* tqscale int. Let X be the centred representative modulo Q A of the value with residues x_i and x'_j. The fast
  floor is the residue of E = (t X - sum_i y_i (Q/q_i)) / Q. With L the number of Q primes, sum_i y_i / q_i
  lies in [0, L), so E = floor(t X / Q) - u with an integer u, 0 <= u < L. Z is congruent to E modulo B and
  lies in [0, (k_a - 1) B), so alpha = (Z - E) / B and the result is E whenever \|E\| < B (m_sk / 2 - k_a + 1).
  The result then lies in [round(t X / Q) - L, round(t X / Q)], where the HPS tqscale gives round(t X / Q).

Both centred representatives, r and alpha, matter: taking r in [0, m~) instead widens the bound on c' to
Q_l (1 + l / m~), and the multiplicative depth of a BFV scheme that uses the result drops (survey, section 5.6).

Checks
------

The int forms run these checks in the order written. Each then has the region, scratch and overlap checks of
its HPS form, with k_a in place of k.

modup int
  src_a resident (HANDLE); the set has an auxiliary base and src_a has extension none (SHAPE); 16 <= e <= 32
  (EXP); addr a multiple of 64 (ALIGN). dst is created at dst_row with the set, domain, polynomial count and
  level l of src_a and extension A.

tqscale int
  src_a resident (HANDLE); t equal to the set's t (T); the set has an auxiliary base and src_a has extension A
  (SHAPE); level equal to the set's Q primes (LEVEL); addr a multiple of 64 (ALIGN). dst is created at dst_row
  with level Q and extension none.

A read error on the table retires MEM_ERROR with every polynomial of dst poisoned. An uncorrectable scratchpad
word in the source or in the scratch retires ECC_ERROR in the same way. Poison, ordering and the domain of the
result are as for the HPS forms: an evaluation-domain source is transformed inside the command and the result
is returned in the evaluation domain.

Tables
------

Both forms read their constants from a table at addr, which the host computes for the level and the set. The
words are fetched over the table reserve of the ``key`` port before the conversions start. Words marked with R
or R^2 are stored as for the conversion table of modup. The others are plain integers.

modup int reads 256 + (k_a + 1) l words. Target b = 0 is the redundant channel m~, and target b = j + 1 is
auxiliary prime a_j. Word offsets are given in the following table.

=========================== ================================================================================
Word offset                 Content
=========================== ================================================================================
64 + s                      [m~ (Q_l/q_s)^-1 R]_{q_s}, for s < l
128 + j + 1                 K_j = [Q_l m~^-1 R^2]_{a_j}, for j < k_a
192 + j + 1                 [-m~ K_j R^2]_{a_j} = [-Q_l R^2]_{a_j}, for j < k_a
256 + s                     [-q_s^-1]_{m~}, plain, for s < l
256 + (j + 1) l + s         [(Q_l/q_s) m~^-1 R^2]_{a_j}
=========================== ================================================================================

tqscale int reads two parts. The fast-floor part at addr is 256 + k_a Q words, with target b the auxiliary
prime a_b. The Shenoy-Kumaresan part at addr + 16,384 is 256 + (Q + 1)(k_a - 1) words, with source s the
prime b_s = a_s of B, target b = 0 the redundant channel m_sk and target b = i + 1 the Q prime q_i.

=================================== ================================================================================
Word offset                         Content
=================================== ================================================================================
64 + i                              fast floor: [t (Q/q_i)^-1 R]_{q_i}, for i < Q
192 + b                             fast floor: [t Q^-1 R^2]_{a_b}, the term of the source's own limb x'_b
256 + b Q + i                       fast floor: [-q_i^-1 R^2]_{a_b}
2048 + 64 + s                       Shenoy-Kumaresan: [(B/b_s)^-1 R]_{b_s}, for s < k_a - 1
2048 + 128 + i + 1                  Shenoy-Kumaresan: K_i = [-B R^2]_{q_i}
2048 + 192                          Shenoy-Kumaresan: [-B^-1 R^2]_{m_sk}, the term of e_sk
2048 + 192 + i + 1                  Shenoy-Kumaresan: [-m_sk K_i R^2]_{q_i} = [m_sk B R^2]_{q_i}
2048 + 256 + s                      Shenoy-Kumaresan: [b_s^-1 R^2]_{m_sk}
2048 + 256 + (i + 1)(k_a - 1) + s   Shenoy-Kumaresan: [(B/b_s) R^2]_{q_i}
=================================== ================================================================================

Each word holds the build's coefficient width in its low bits. The engine checks no table word; wrong constants
give wrong results, not errors.

Scratch
-------

The scratch rows of the int forms are given in the following table, in limbs of N / (2 x lanes) rows.

=========== ======================== ========================
Command     Coefficient domain       Evaluation domain
=========== ======================== ========================
modup int   0                        c l
tqscale int c k_a                    c (Q + 2 k_a)
=========== ======================== ========================

Key switching
=============

ksw switches the last polynomial of src_a from the key's source secret to its target secret by hybrid key
switching, and auto applies an automorphism first (section `Automorphism`_). Both follow the hybrid key
switching of the survey "Efficient Large-Integer Arithmetic for FHE" (section 5.4), with ModUp by fast basis
extension and ModDown by round(x / P).

Key record
----------

ksw and auto take a 64-byte key record at addr, given in the following table.

====== ============ ==========================================================================================
Word   Bits         Field
====== ============ ==========================================================================================
0      [63:0]       address of the streamed half; bits [5:0] are ignored
1..4   [255:0]      seed of the regenerated half, word 1 holding bytes 0 to 7
5      [7:0]        dnum, [15:8] alpha (Q primes per digit), [23:16] L (the key's level), [31:24] beta and
                    [39:32] r' (0 in a hybrid record, section `Key decomposition`_)
6      [63:0]       address of the digit-constant table; bits [5:0] are ignored
7      [63:0]       decomposed key: address of the group-constant table; bits [5:0] are ignored
====== ============ ==========================================================================================

Digit j holds the Q primes j alpha to min((j + 1) alpha, L) - 1. A record is well formed when alpha >= 1,
1 <= L <= the set's Q primes and dnum = ceil(L / alpha). At level l <= L the command uses the d = ceil(l / alpha)
digits that start below l, and the last of them is cut at l. Digit j of level l has size_j primes starting at
first_j = j alpha and T_j = l + k - size_j target primes: the Q primes below l outside the digit in ascending
order, then the P primes.

Key material
------------

A key has two halves, each dnum digits of L + k limbs. Key limb m is Q prime m for m < L and P prime m - L
above. Both halves hold R^2-scaled words: the word u of digit j and key limb m stands for the key value
[u R^-2] modulo the limb's prime. Half 0 (b) is streamed from memory and half 1 (a) is regenerated on chip.

The streamed half is digit-major: digit j, then key limb m, then N words in evaluation-domain order. Limb m of
digit j starts at its address + (j (L + k) + m) N w, with w the coefficient bytes, and every word is canonical.

The regenerated half of digit j and key limb m is the output of SHAKE128 over 38 bytes: the 32-byte seed, one
byte j, one byte m and a 4-byte little-endian chunk index c. One stream gives coefficients 128c to 128c + 127
of that limb in evaluation-domain order. It is read as little-endian words of 8 bytes (W64) or 4 bytes (W32),
each masked to the bit length of the limb's prime q, and a word is kept if it is below q. The kept words give
the coefficients in order, and the rest of the stream is not used.

Digit-constant table
--------------------

The table holds one 64 KiB entry per level, level l at the table's address + (l - 1) x 65,536. Inside the
entry, digit j has a packed block of size_j + T_j + size_j T_j little-endian 64-bit words starting at word
j x S, where S = 8 x ceil((a + T + a T) / 8) with a = min(alpha, L) and T = L + k - a. The words of digit j are given in
the following table, for s < size_j and targets t < T_j in the order of section `Key record`_.

=========================== ================================================================================
Word of the block           Content
=========================== ================================================================================
s                           [(D_j / q_{first_j + s})^-1 R] modulo q_{first_j + s}
size_j + t                  [-D_j R^2] modulo target t
size_j + T_j + t size_j + s [(D_j / q_{first_j + s}) R^2] modulo target t
=========================== ================================================================================

D_j is the product of the primes of digit j at level l. The reciprocals of fast basis extension come from the
parameter-set table. The command reads each digit's block before that digit's ModUp, so the reads of one
command come after its key record and overlap its key stream.

.. _Key switching result:

Result
------

Let x be the last polynomial of src_a at level l, in the coefficient domain, and c the polynomial count.
For every digit j, r_j is x modulo D_j extended to every Q prime below l and every P prime by fast basis
extension (the centered representative of x modulo D_j, with the guard band of modup for base D_j). For each
half h and limb prime p the inner product is s_h = sum_j r_j u_{h,j} R^-2 mod p, over Q_l P. The key-switched
pair is o_h = round(s_h / P) modulo each q_i (i < l), with the guard band of moddown.

dst is created at dst_row with two polynomials, level l, no P primes, and the set and domain of src_a. For
c = 1 it holds (o_0, o_1), for c = 2 (src_0 + o_0, o_1) and for c = 3 (src_0 + o_0, src_1 + o_1), where src_i is
polynomial i of src_a. For an evaluation-domain src_a every value above is taken of the inverse transform and
dst holds the forward transforms.

With the key's gadget factor (1 modulo the primes of its own digit, 0 modulo the others), a key half 0 of
value -a s' + e + P g_j s, with a the value of half 1, switches a ciphertext under s to one under s'.

Scratch and window
------------------

ksw needs l + g (l + k) + 2 (l + k) + 2w + 2k limbs of N coefficients in its scratch handle, and auto needs
c l limbs more. The window holds w limb-digits of each key half. g and w are chosen by the host to fit its
scratch. The largest limb counts that fit in the scratchpad are given in the following table.

=========== ============ ============ ============ ============
N           W64 full     W32 full     W64 layout   W32 layout
=========== ============ ============ ============ ============
2^10        1,024        2,048        32           64
2^11        512          1,024        16           32
2^12        256          512          8            16
2^13        128          256          --           --
2^14        64           128          --           --
2^15        32           64           --           --
2^16        16           32           --           --
=========== ============ ============ ============ ============

The host should choose g = d (or the build's largest group, if d is larger) and w >= 2 g whenever the scratch
holds them, because with more groups or a smaller window a key switch waits on fixed costs rather than on a
unit at its limit. Every group after the first runs its digit pass and the forward transform of its first
position after the last inner product of the group before. With w below 2 g the key stream of a position can
start only when the inner product of the position before has freed its window space. At the ksw target
parameters on W64 full, with an evaluation-domain source, that step between groups takes about 1,800 cycles,
and g = d = 3 met the cycle target with w = 24, 9 and 6 and missed it with w = 3, while g = 1 and g = 2 missed
it with w = 24 (known issue K21).

.. _Key switching checks:

Checks
------

ksw and auto run these checks before any traffic, in this order: src_a resident (HANDLE); auto: k odd and
below 2N (AUTO_K); src_a with extension none on a set with at least one P prime (SHAPE); 1 <= g <= the build's
largest group (16 in the full-size builds, 4 in the layout builds) and w >= 1 (WINDOW); addr a multiple of 64
(ALIGN); the dst and scratch regions fit (REGION); the dst region overlaps neither src_a nor scratch, scratch
overlaps neither, and the scratch handle differs from src_a and dst (OVERLAP).

The command then reads the key record and checks it: a record that is not well formed or a descriptor dnum
that differs from the record's (DNUM), l > L (LEVEL), and w < min(g, d) (WINDOW), because the inner product needs
all digits of a group for one limb before it frees window space. A failed record check retires INVALID with no
traffic after the record read. dst is created when the command issues, so it is then resident and poisoned, and
the scratch handle is not resident. A read error on the record retires MEM_ERROR.

Poison applies as for the other commands: a poisoned polynomial of src_a retires the command POISONED without
traffic. A read error on the key record, a digit block or the streamed half retires MEM_ERROR, and an
uncorrectable scratchpad word read by the command retires ECC_ERROR. Both poison dst, the scratch handle is
not resident after the command (except after INVALID from the checks before traffic), and other commands keep
running.

Automorphism
============

auto maps every polynomial a(X) of src_a to a(X^k) in Z_q[X]/(X^N + 1), limb by limb, and then key-switches
the result as ksw does, with the key's source secret s(X^k). k must be odd and below 2N.

In the evaluation domain, storage position p of a limb holds the value at psi^(2 brv(p) + 1), with brv over
log2 N bits (section `Arithmetic`_). Position p of the result takes position brv((k brv(p) + (k - 1) / 2) mod N)
of the source, a permutation of each limb that needs no arithmetic. k = 2N - 1 maps slot i to slot N - 1 - i.

The command permutes the evaluation-domain form of every polynomial into its scratch (the c l limbs that auto
needs beyond ksw) and key-switches that copy. A coefficient-domain src_a is transformed first, and dst is
returned in the coefficient domain.

Hoisted rotations
=================

A run of rotations of one ciphertext can share the ModUp of its last polynomial. hoist splits the last
polynomial of src_a into the key's digits, extends every digit to Q_l and P and transforms it, and keeps the
result in a raised handle. hrot then key-switches X to X^k for src_a with the raised digits in place of a new
ModUp, so each rotation costs its inner products, its key streams and its ModDown. With k = 1 hrot is a hoisted
ksw. The commands use the key record, digit-constant table and key material of section `Key switching`_, and
the permutation of section `Automorphism`_.

Raised handle
-------------

hoist creates the raised handle r at dst_row. r holds d = ceil(l / alpha) digit polynomials of l + k limbs
each, in the evaluation domain. Digit j comes first in digit order, then its limbs in the order q_0 to
q_{l-1}, p_0 to p_{k-1}, so limb m of digit j occupies N / (2 x lanes) rows from base + (j (l + k) + m) N /
(2 x lanes). Its set, level, dnum and alpha are kept in the handle table with one poison bit.

alpha is known only once the key record has been read, so the region of r is fixed at decode as dnum (l + k)
limbs, with dnum from the descriptor. This bounds d, because l <= L and dnum = ceil(L / alpha). The region end
dst_row + dnum (l + k) N / (2 x lanes) is computed without overflow, because the product alone reaches
8,355,840 rows (dnum 255, l + k = 64 and 512 rows per limb at N = 2^16 on W64 full). The OVERLAP checks of hrot
and the ordering of section `Ordering`_ use this region for as long as r is resident, even where d < dnum
leaves its last rows unwritten. d and alpha are
written into the handle table when the hoist frees its context, which is before any hrot that reads r issues.

Only hrot reads a raised handle, as its src_b. Every other command that names r as a source, and every command
that names it as a destination that it keeps or reads (an in-place ntt or intt, a destination with create 0,
the destination of mac), retires INVALID (SHAPE). That check comes right after the residency check of the
operand concerned, and the checks written before it keep their place. A mac into r whose sources are in the
coefficient domain therefore retires INVALID (DOMAIN). store of r retires INVALID (SHAPE) the same way. As for any
destination, such a command poisons r, so every later hrot on it retires POISONED. A store or any other command
that names r only as a source leaves r unchanged, because r is not its destination. Every command that creates
a handle at r's number replaces r, load included, and a command that names r's number as its scratch handle
leaves it not resident.

hoist
-----

hoist takes dst (r), src_a (s), scratch, dst_row, scratch_row, dnum and addr (the key record). Its checks run
before any traffic, in this order:

* src_a resident (HANDLE) and not raised (SHAPE);
* src_a with extension none on a set with at least one P prime (SHAPE);
* addr a multiple of 64 (ALIGN);
* the region of r at dst_row and the scratch region fit (REGION);
* the region of r overlaps neither src_a nor the scratch region, the scratch region does not overlap src_a,
  and the scratch handle differs from src_a and dst (OVERLAP).

r is created when the command issues, so it is then resident and poisoned, and the scratch handle is not
resident. The command reads the key record and checks it: a record that is not well formed or a descriptor
dnum that differs from the record's (DNUM), and l > L (LEVEL). Any key of the same set, dnum and alpha serves.
For every digit the command then reads the digit's block of the digit-constant table at level l, extends the
digit and transforms the raised limbs. It uses no key material. An evaluation-domain s is transformed into the
scratch region first. A coefficient-domain s needs no scratch, and its scratch and scratch_row are then
ignored.

On OK, for every digit j < d, digit j of r holds r_j of section `Result`_ under `Key switching`_ (x modulo D_j
extended to every Q prime below l and every P prime, with the guard band of modup for base D_j), transformed
limb by limb with the limb's own prime. The limbs of the digit's own primes hold x itself, transformed.

hrot
----

hrot takes dst, src_a (s), src_b (r), scratch, dst_row, scratch_row, addr (the key record), group g,
window w and k. The descriptor's dnum is not used. Its checks run before any traffic, in this order:

* src_a resident (HANDLE) and not raised (SHAPE);
* k odd and below 2N (AUTO_K);
* src_a with extension none on a set with at least one P prime (SHAPE);
* src_b resident, raised and of the set of src_a (SHAPE), and of the level of src_a (LEVEL);
* 1 <= g <= the build's largest group and w >= 1 (WINDOW);
* addr a multiple of 64 (ALIGN);
* the dst and scratch regions fit (REGION);
* the dst region overlaps neither src_a, r nor the scratch region, the scratch region overlaps neither src_a
  nor r, dst differs from src_b, and the scratch handle differs from src_a, src_b and dst (OVERLAP).

dst is created when the command issues, with two polynomials, level l, no P primes and the set and domain of
src_a, and the scratch handle is not resident. The command reads the key record and checks it: a record that
is not well formed, or whose dnum or alpha differs from those of r (DNUM), l > L (LEVEL), and w < min(g, d)
with d from r (WINDOW). The key streams, groups and window then follow ksw with d taken from r, and the
command reads no digit-constant table.

Let c be the polynomial count of src_a, src_0 and src_1 its first polynomials, and sigma_k the automorphism
X to X^k applied limb by limb, in the evaluation domain as the permutation of section `Automorphism`_. For each
half h and each limb prime p of Q_l and P, the inner product is

.. code-block:: text

   s_h = sum over j < d of sigma_k(digit j of r) x u_{h,j} R^-2      (mod p, evaluation domain)

where u_{h,j} is the key word of half h, digit j and the limb's key limb. The key-switched pair is
o_h = round(s_h / P) modulo each q_i (i < l) of the inverse transform of s_h, with the guard band of moddown.
For c = 1 dst holds (o_0, o_1), for c = 2 (sigma_k(src_0) + o_0, o_1) and for c = 3 (sigma_k(src_0) + o_0,
sigma_k(src_1) + o_1). For an evaluation-domain src_a dst holds the forward transforms of these values, and for
a coefficient-domain src_a the values themselves. With k = 1 the result equals that of ksw with the same key.

The extension of a digit is centred, so sigma_k of r_j equals the extension of sigma_k(x modulo D_j) wherever
the estimate takes the exact branch. The result therefore equals that of auto with the same key and k wherever
no coefficient of a digit of x lies inside the guard band of modup for its base, and inside that band it may
differ as the estimate may. A key whose half 0 is -a s' + e + P g_j s(X^k) switches a ciphertext under s to
one under s' that decrypts to m(X^k).

Scratch of hoist and hrot
-------------------------

The scratch rows of the two commands are given in the following table, in limbs of N / (2 x lanes) rows from
scratch_row, for c polynomials, level l, k P primes and the descriptor's g and w.

=========== ================================================ ==========================================
Command     Evaluation-domain src_a                          Coefficient-domain src_a
=========== ================================================ ==========================================
hoist       l                                                0
hrot        2 g + 2 (l + k) + 2 w + 2 k + (c - 1) l          2 g + 2 (l + k) + 2 w + 2 k + c l
=========== ================================================ ==========================================

hoist needs the coefficient-domain copy of the last polynomial that the extension reads, the first term of
the scratch of ksw, and r itself holds the raised digits.

The scratch of hrot follows from the l + g (l + k) + 2 (l + k) + 2 w + 2 k limbs of ksw. The copy of the input
(l) is not needed, because hrot extends nothing. The raised digits of one group (g (l + k)) become a ring of two
positions of up to g permuted raised limbs each (2 g): the raised limbs of a position are permuted into one
half of the ring while the inner product of the position before reads the other. The accumulators of both
halves (2 (l + k)), the key windows (2 w) and the coefficient-domain P accumulators of the fused ModDown (2 k)
stay as in ksw. The permuted other polynomials of src_a take (c - 1) l, and a coefficient-domain src_a takes l
more for the forward transform of each of them before its permutation, as in auto. At the ksw target (l = 6,
k = 2, g = 3, w = 6, c = 2) hrot needs 44 limbs against 74 for auto.

Poison, errors and ordering
---------------------------

After its checks pass, hoist or hrot retires POISONED without traffic when a polynomial of src_a is poisoned,
and hrot also when r is poisoned. The destination (r for hoist) is then poisoned.

The errors of the two commands are given in the following table. In every case but INVALID from the checks
before traffic, the scratch handle is not resident after the command.

============================================== ==============================================================
Event                                          Effect
============================================== ==============================================================
hoist: key record or digit block read error    MEM_ERROR; r poisoned, so every hrot on it retires POISONED
hoist: uncorrectable scratchpad word read      ECC_ERROR; r poisoned
hrot: key record or streamed half read error   MEM_ERROR; dst poisoned; r and the other hrot on it are not
                                               affected
hrot: uncorrectable word of r                  ECC_ERROR; dst poisoned. r is not poisoned and the word is not
                                               repaired by the read, so every hrot that reads it retires the
                                               same way until r is written again, and the host runs the
                                               hoist again
hrot: other uncorrectable scratchpad word      ECC_ERROR; dst poisoned
hrot with dst equal to src_b                   INVALID (OVERLAP); r poisoned, as the destination
============================================== ==============================================================

hoist writes the whole region of r and its scratch, and hrot reads src_a and r and writes dst and its
scratch, so the conflicts of section `Ordering`_ apply. Several hrot commands on one r with their own dst and
scratch handles only read r, so they issue together and overlap on the units. A command that writes r, or rows
of its region, waits for every hrot in flight that reads r. An hrot waits for the hoist that writes its r to
free its context, so its record checks see the d and alpha of that hoist.


Key decomposition
=================

ksw and auto also take keys whose pieces are decomposed once more, as in the key decomposition of Kim, Lee, Seo
and Song (the survey "Efficient Large-Integer Arithmetic for FHE", section 6.2, reference KLSS23). Such a key
replaces the inner product over Q_l and P by one over a basis T of auxiliary primes, so each digit is extended
to the T primes only. The result is that of hybrid key switching with the same digits, the same ModDown and the
same guard bands (section `Key switching result`_), so a host can use both kinds of key side by side.

Key groups and pieces
---------------------

A decomposed key groups the key's primes into key groups of beta primes. The P primes p_0 .. p_{k-1} form
kp = ceil(k / beta) groups and the Q primes q_0 .. q_{L-1} form ceil(L / beta) groups, the last of each
possibly smaller. B_i is the product of the primes of group i. T is the product of the first r' auxiliary primes
a_0 .. a_{r'-1} of the set (section `Auxiliary base`_).

For each digit j, half h and key group i the key holds a piece kappa_{h,j,i}, a polynomial with integer
coefficients in [-B_i / 2, B_i / 2] that is congruent modulo B_i to the hybrid key half of section `Key
material`_ (digit j, half h). The host may choose any such lift. A piece is stored as its residues modulo each T
prime in the evaluation-domain order, R^2-scaled as the hybrid key words are.

At level l the command uses the kp P groups and the kq = ceil(l / beta) Q groups that start below l, the last
of them cut at l. The key positions of a command run over those groups, P groups first, with r' T limbs each.
The command reads the image limbs, digit blocks and group blocks of those groups and of its d digits only.

Decomposed record and image
---------------------------

A hybrid record has beta = 0 (word 5 bits [31:24]) and r' = 0 (bits [39:32]). A decomposed record has beta >= 1
and r' >= 1, the address of its key image in word 0 and that of its group-constant table in word 7 (bits [5:0]
of both ignored), and the other fields of section `Key record`_ but the seed, which it does not use. A record
with only one of beta and r' at 0 is malformed. Both halves of a decomposed key are streamed from memory over
``key``, because the pieces of half 1 are small lifts of a uniform polynomial, which rejection sampling in the T
primes cannot produce.

The image is digit-major, then half, then key position, then N words in evaluation-domain order. With L' =
ceil(L / beta) r' and K' = L' + kp r', key position m of a digit and half is T limb t of Q group g at m = g r'
+ t and T limb t of P group g at m = L' + g r' + t. Limb m of half h of digit j starts at the image address +
((2 j + h) K' + m) N w, with w the coefficient bytes, and every word is canonical. A decomposed record is well
formed when it is well formed as a hybrid record, 1 <= beta <= max(L, k), r' >= 1 and K' <= 127.

Group-constant table
--------------------

The digit-constant table of a decomposed key has the layout of section `Digit-constant table`_ with T_j = r'
targets, the T primes in order, and the block stride S = 8 x ceil((a + r' + a r') / 8), a = min(alpha, L).

The group-constant table holds one 64 KiB entry per level, level l at the table's address + (l - 1) x 65,536.
Inside the entry, the block of the i-th key group of the level (P groups first) starts at word i x S' with
S' = 8 x ceil((r' + beta + r' beta) / 8), and holds r' + n_i + r' n_i little-endian 64-bit words, n_i being
the group's primes at that level. Its words are given in the following table, for T primes t_s, s < r', and
targets b < n_i in ascending order.

=========================== ================================================================================
Word of the block           Content
=========================== ================================================================================
s                           [(T / t_s)^-1 R] modulo t_s
r' + b                      [-T R^2] modulo target b
r' + n_i + b r' + s         [(T / t_s) R^2] modulo target b
=========================== ================================================================================

The command reads each group's block after the inner products of that group, over the table reserve of the
``key`` port. With beta <= max(L, k) an entry holds at most 3,072 words. As for the other tables, the order of
these reads and of the image reads against a store to the same memory is free (section `Ordering`_).

Decomposed result
-----------------

Let r_j be the ModUp of digit j of section `Key switching result`_, taken as an integer polynomial. For each
half h and active key group i, the engine forms u_{h,i} = sum_j r_j kappa_{h,j,i} modulo T, and gives each prime b
of group i the residue of the centred representative of u_{h,i} modulo T, using the fixed-point estimate of
section `Fast basis extension`_ over the T primes. ModDown and the combination with the other polynomials of
src_a follow as for a hybrid key.

If T > 2 d N D_max B_max, where D_max is the largest digit product at level l and B_max the largest product of a
key group of the key (a group cut at l keeps the bound of its whole product), every coefficient of sum_j r_j
kappa_{h,j,i} lies inside (-T / 4, T / 4), and dst equals the hybrid result with the key whose half h of digit j
is kappa_{h,j,i} modulo the primes of group i. The engine does not check this bound. With a smaller T the result
is not defined.

Decomposed scratch and window
-----------------------------

ksw with a decomposed key needs l + g r' + 4 r' + 2 w + 2 (l + k) limbs of N coefficients in its scratch handle,
and auto needs c l limbs more. The window holds w limb-digits of each half, 2 w in all, shared by both halves.

Decomposed key checks
---------------------

A descriptor with tprimes r' (word 3 bits [31:24]) other than 0 asks for a decomposed key. It adds two checks to
those of section `Key switching checks`_: the set has at least r' auxiliary primes (SHAPE, after the SHAPE check
there), and w <= 127 (WINDOW, after the WINDOW check there). The region checks use the scratch size above.

After the record read, a record r' that differs from the descriptor's and a decomposed record that is not well
formed retire INVALID with DNUM, which comes first among the record checks. A decomposed key needs every digit in
one group and in the window, so g < d or w < d retires WINDOW in place of the hybrid condition. hoist and hrot
take hybrid records only, and retire DNUM for a record with beta or r' other than 0. A read error on the record, a
digit block, a group block or the key image retires MEM_ERROR, and errors and poison are otherwise as for a
hybrid key.


Partitioned sets
================

A parameter set can be held by T tiles together, each tile a copy of this block. Each tile keeps the limbs of
its own share of the set's primes and runs every command on them, and the tiles exchange over the tile link the
limbs that a command needs from the primes of other tiles. The host writes the same registers (apart from
TILE.INDEX) and the same command sequence to every tile, and the results of a command on the tiles together
equal its one-tile results, limb by limb.

In this release partitioned sets run basis, load, store, ntt, intt, add, sub, mul, mac, fence and rescale.
modup, moddown, tqscale, ksw, auto, hoist and hrot, the int forms and a load with extension A retire INVALID
(SHAPE) on a partitioned set.

Tile link
---------

The tiles form a unidirectional ring in which tile t drives tile (t + 1) mod T. Each tile has the link ports
given in the following table. The flit struct is a type parameter of ``rp_top`` (``link_flit_t``, default
``rp_pkg::rp_link_flit_t``).

====================== ========= ================================================================================
Port                   Direction Use
====================== ========= ================================================================================
``link_rx_i``          in        flit from the upstream tile: ``up``, ``valid`` and 512 data bits
``link_rx_credit_o``   out       one-cycle pulse per packet slot of the input buffer given back upstream
``link_tx_o``          out       flit to the downstream tile
``link_tx_credit_i``   in        credit pulse from the downstream tile
====================== ========= ================================================================================

A packet is one header flit followed by ``flits`` data flits, at most one flit per cycle, with no idle cycle
inside a packet. A DATA packet carries one scratchpad row in F = row bytes / 64 data flits (16 on the full-size
builds, 2 on W64 layout and 1 on W32 layout), data flit f holding row bytes 64 f to 64 f + 63, that is banks
4 f to 4 f + 3 as stored. A READY and a poisoned DATA packet have no data flits. The header flit is given in the
following table. Its bits [511:80] are 0.

========= ========== ===================================================================================
Bits      Field      Content
========= ========== ===================================================================================
[1:0]     kind       1 READY, 2 DATA
[7:2]     src        tile that injected the packet
[13:8]    dst        receiving tile (DATA to one tile)
[14]      bcast      every tile but ``src`` receives the packet
[15]      poison     DATA with no data flits, poisoned
[16]      reserved   0
[21:17]   flits      data flits that follow
[27:22]   xchg       DATA: exchange x
[31:28]   reserved   0
[47:32]   seq        partition sequence number n of the command
[63:48]   tag        descriptor tag of the command
[79:64]   index      DATA: packet index inside the exchange
========= ========== ===================================================================================

Every input buffer holds B packets, with B given for each configuration in the table below. A tile keeps the
free packet slots of its downstream buffer as credits. After a tile is enabled and sees ``up`` from its upstream
tile, it gives back B credits, and then one as each slot frees. A slot frees when its packet has been written
to the scratchpad (or discarded) and, if the packet goes on, forwarded whole. A packet goes on when it is for another tile, or when it is a broadcast and the
downstream tile is not its source. A packet that goes on starts when one credit is held. A packet of the tile's
own starts only with two credits and an idle output, and it is staged whole first, so it never pauses.
Forwarding goes before injection. The input buffer is a queue: packets are decoded, written and forwarded in
arrival order.

The link's scratchpad requests are served within 15 cycles of their first request (the arbiter's bound of
STARVE_CYCLES + ports - 1), and a row write waits for at most one row read of the tile's own sends, so a packet
that goes on starts at most 2 x 15 + 2 F cycles after its decode, counting the cycles in which a credit is held.
B and this bound are given in the following table. B is the smallest buffer with which a tile injects one packet
every F + 1 cycles over the credit loop of F + 8 cycles that ``test_throughput`` of ``make test-link`` measures.

=================== ==== ==== =========================================
Configuration       F    B    Forward start after decode, cycles
=================== ==== ==== =========================================
W64 full, W32 full  16   3    62
W64 layout          2    5    34
W32 layout          1    6    32
=================== ==== ==== =========================================

Link registers and start
------------------------

A tile with TILE.COUNT of 0 or 1 leaves the link unused: ``link_tx_o`` stays 0 and no credit is returned.
TILE.COUNT above 64 acts as 64. While the tile is in reset, while ENABLE is 0 and while the tile is down,
``link_tx_o`` and ``link_rx_credit_o`` are 0, incoming flits and credit pulses are ignored and the credit count
is held at 0. To start
a ring the host brings every tile to STATUS.DRAINED, writes TILE (index t and count T) and SEQ_BASE (the same
on every tile), and sets LINK_CTRL.ENABLE on every tile. A tile drives ``up`` from the cycle after ENABLE is
set until ENABLE is cleared, the tile is reset, or it goes down. LINK_STATUS.UP is 1 while the tile drives
``up`` and sees ``up`` from upstream.

A tile goes down when ``up`` from upstream falls while ENABLE is 1, or when it discards a packet as a protocol
error (section `Exchanges`_), so the reset or disable of one tile takes the whole ring down within 2 (T - 1) cycles,
two register stages per tile. A tile that goes down sets LINK_STATUS.DOWN and IRQ_STATUS.LINK, drops ``up``, discards its
input buffer and every later flit without returning credits, and ends every exchange in flight: each command
with an exchange outstanding retires LINK_ERROR, and a command that exchanges and issues while the tile is down
or not enabled retires LINK_ERROR without exchanging. Clearing ENABLE ends every exchange in flight in the same
way, empties the input buffer, the READY counts and the credits, and does not set DOWN. To restart, the host
clears ENABLE on every tile, brings every tile to STATUS.DRAINED, writes SEQ_BASE and sets ENABLE again on every
tile.

Descriptor i gets the partition sequence number n = (SEQ_BASE + i - i_0) mod 2^16, where i_0 is the value of
RETIRED when ENABLE was set, so a command has the same n on every tile, also when a descriptor is fetched again
after a fetch error. SEQ_NEXT gives the n of the next descriptor to issue. The tag of a command is the XOR
of the 32 16-bit halves of its descriptor.

With CTRL.HALT_AT set, every descriptor below HALT_AT (a count as in CMD_PROD and RETIRED) issues and retires
as usual and none at or above it issues. One fetched ahead of that point is held and issues once HALT_AT is
cleared or raised. STATUS.IDLE then requires every descriptor below HALT_AT to have retired, in place
of HALT. So every tile of a ring stops after the same command. CTRL.HALT stops issue at a point that can differ
between tiles and must not be used while exchanges are in flight.

Partitioned parameter sets
--------------------------

The table of a partitioned set gives T and each tile's share of its primes in the words given in the
following table. A share is a run of consecutive prime indices, and tile t's share runs from its first prime to
the first prime of tile t + 1 (to Q, or k, for the last tile). A tile may have an empty share of either kind.

=========== ============================================================================================
Word        Content
=========== ============================================================================================
2           [6:0] tiles T (0 or 1: not partitioned), [15:8] largest Q share, [23:16] largest P share
8 to 15     byte t of the 64: first Q prime of tile t
16 to 23    byte t of the 64: first P prime of tile t, counted from p_0
=========== ============================================================================================

A basis with T of 2 or more fails with INVALID (SET) unless T is at most 64 and equals TILE.COUNT, TILE.INDEX is below T, the
tile's first Q prime and its first P prime are 0 for tile 0, the tile's own shares run forwards and end at or below Q and k, and neither
own share exceeds its stated largest share, which in turn is at most Q or k. The engine reads only the words of
its own tile and of the next, so the host keeps the shares of all tiles consistent. The host uses a partitioned set
only after its basis has retired OK on every tile.

On tile t a handle of a partitioned set holds, for each polynomial, its own Q primes below its level l in order
and then, with extension P, its own P primes, L_t limbs in all. Its rows and its memory image follow the rules
of section `Handles`_ with L_t in place of L. A tile whose share holds no prime of a handle holds no limb of it.

The checks are the one-tile checks, with every region sized as if each tile held the largest share: with
l' = min(l, largest Q share) Q limbs and, with extension P, the largest P share of P limbs. Every tile therefore
reaches the same check result. Poison, memory and scratchpad errors can differ between tiles. A handle with
extension P is sized with both largest shares, although a tile may hold fewer limbs of both kinds together.

Exchanges
---------

A command that exchanges has a list of at most 64 exchanges that every tile derives from its descriptor and
the set. An exchange x has one sending tile, is received by every other tile (broadcast), and has a number of
packets of one row each. The exchanges of rescale by d primes are given in the following table, for c polynomials and
R = N / (2 x lanes) rows per limb.

============ ============================================================================================
Exchange     Content
============ ============================================================================================
x = t < d    the owner of q_m, m = l - 1 - t, sends limb m of every polynomial in the coefficient domain,
             packet p R + r holding row r of polynomial p (c R packets)
============ ============================================================================================

A tile receives exchange x into its receive region, packet i at row base + x c R + i. The owner of q_m
reserves the rows of exchange t as well and leaves them unused. On a partitioned set the scratch region of a
rescale is c s' + d c limbs from scratch_row, with a span of s' = l' + d - 1 limbs per polynomial in the
coefficient domain and l' + d in the evaluation domain (one limb more than the one-tile span with l' in place of
l, because a tile that does not hold q_{l-1} lifts into up to l' own primes), and the receive region is its last
d c limbs: base = scratch_row + c s' R. The whole region is checked for REGION and
OVERLAP and counts as rows that the command writes (section `Ordering`_), also where the one-tile span is 0.

Every tile numbers the commands that exchange in issue order from 0 after ENABLE is set (the exchange ordinal),
and every tile opens the same commands in the same order. At issue a tile sends one READY of the command,
broadcast, ahead of any packet of its own of that command, and it counts the READYs that it has received from
each other tile, so that the e-th READY from a tile belongs to its command of ordinal e. A tile sends the packets of its command of ordinal e only once it has
received e + 1 READYs from every other tile. It sends its exchanges in the order of the list, and the exchanges
of its commands in issue order. A receiver writes each packet at its row and counts exchange x received when
its last packet (index c R - 1) has been written or, when that is a poisoned packet with no data, has reached
the head of the input buffer, after every earlier packet has been written. The packets of one exchange arrive in
index order because one tile sends them over one path.

A tile whose command reads a poisoned polynomial sends every packet that it owes poisoned, writes nothing that
it receives and retires POISONED. A tile that meets an error in the command after issue (an uncorrectable
scratchpad word in a row it sends, for example, which poisons that packet) sends every remaining packet of the
command poisoned and retires with its own status. A tile that receives a poisoned packet retires the command
POISONED and poisons its destination. A command completes only once every exchange it receives has arrived,
also after an error. A command that retires LINK_ERROR poisons every polynomial it writes, as for MEM_ERROR. A
DATA packet whose n has no command in flight, or whose tag differs from that of command n, is a protocol error:
it is discarded, LINK_STATUS.PROTOCOL is set, and the tile goes down. The tag of a READY is not checked, so
descriptors that differ between rings but open the same commands are found only by their DATA packets.

When more than one of these meets one command, which status it retires with is free among them.


Errors and poison
=================

Errors are contained to the command that meets them and to the commands that later read its results. The events
are given in the following table.

====================================== ===========================================================================
Event                                  Effect
====================================== ===========================================================================
Check fails                            INVALID, no traffic, destination poisoned (section `Commands`_)
Read error on a command's data         MEM_ERROR; the rest of the command is skipped, reads already issued drain;
                                       destination polynomials poisoned
Write-response error of a store        MEM_ERROR; the handle is unchanged
Single-bit scratchpad error            corrected, ECC_CORR counts the access
Double-bit scratchpad error            ECC_ERROR in the command that read it; ECC_UNCORR counts the access;
                                       destination polynomials poisoned
Link down, ENABLE cleared, protocol     LINK_ERROR in every command with an exchange in flight or issued
error                                  since; destination polynomials poisoned (section `Exchanges`_)
Poisoned packet received               POISONED; destination polynomials poisoned
Read error on a descriptor             issue stops at that descriptor (below)
Write-response error of a record       the command retires with its status; IRQ_STATUS.ERROR is set
====================================== ===========================================================================

When both a memory and a scratchpad error hit one command, which status it reports is free. Other commands and
handles keep running.

When a descriptor fetch returns an error, the engine stops issuing at that descriptor, discards descriptors
fetched after it, lets every command in flight retire, and sets STATUS.FETCH_ERROR, FETCH_ERR_INDEX and
IRQ_STATUS.ERROR. They are set once every earlier descriptor has been taken for decode, which can be before the
earlier commands retire. No completion record is written for the failed descriptor. Writing CTRL.RESUME clears
FETCH_ERROR and fetches that descriptor again.

Reset, halt and idle
====================

Reset returns every state machine, queue, context, handle (not resident), parameter set (not resident),
register and counter to its reset value. Scratchpad and table contents are not cleared. While ``rst_ni`` is low
no AXI valid or ready is driven high on any port, so no transfer is accepted or started, and the link ports
drive 0 and ignore their inputs (section `Link registers and start`_). The first cycle after
``rst_ni`` rises is a normal cycle on every port, apart from RREADY and BREADY (section `Ports`_).

An AXI manager cannot abandon a burst, so a reset while transfers are outstanding must also reset the attached
interconnect and memory. To reset the block alone, software sets CTRL.HALT and waits for STATUS.IDLE. With HALT
set no command issues, no descriptor read is requested, and the commands in flight run to retirement. A
descriptor read requested before HALT was set can still start, and IDLE waits for it. STATUS.IDLE is 1 when
HALT is set, no descriptor read is requested or outstanding, no context is in flight, every completion record has
been acknowledged, and no AXI transfer is outstanding on either port. Once IDLE is 1 no transfer can start
until HALT is cleared, and IDLE stays 1 until then, so a reset after IDLE is safe.

Interrupts
==========

``irq_o`` is high while any IRQ_STATUS bit is set together with its IRQ_ENABLE bit. THRESHOLD is set each time
IRQ_THRESH further commands have retired. The count restarts at 0 when IRQ_THRESH is written. ERROR is set when a
command retires with a status other than OK or a descriptor fetch fails. LINK is set when the tile link goes
down or a packet is discarded (LINK_STATUS.DOWN or PROTOCOL). DRAINED is set when the engine becomes
drained: ENABLE is 1, every descriptor up to CMD_PROD has retired, and no completion record is outstanding
(STATUS.DRAINED shows the condition).
