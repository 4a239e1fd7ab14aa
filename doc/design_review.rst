==================
Design review
==================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the requirements and the plan. A
second round of cases came from a later reading of the plan. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. A row whose test does not exist yet says so.

The findings are listed in the following table.

===== ===================================================== ============= ==================================================== ==========================================================
ID    Failing case                                          Severity      Fix                                                  Test or run
===== ===================================================== ============= ==================================================== ==========================================================
R1    Key streams emitted first and flow-controlled by      Hang          Each key half is one stream micro-operation driven   Not built yet. Planned: ksw with w = 1 and 2 and a key
      later inner-product events deadlock when the key                    by window credits from the inner product; the key    larger than the window; credit-counter assertions.
      is larger than the window (24 Q + 8 P, dnum 4).                     record and digit constants are fetched first.
R2    At N = 2^16 the scratchpad holds 16 limbs, so the     Missed        Capacity table and scratch formula in the            Limb-count table in the interface specification; the
      largest parameter sets of the survey's Table 1 do     requirement   specification; ksw takes g and w; larger sets are    oversized-region check is tested (``test_invalid_reasons``).
      not fit, and ksw with all digits resident does not                  partitioned across tiles later.                      ksw at 2^14 with g = 1: not built yet.
      fit at 2^14.
R3    Two ksw sharing a scratch handle overwrite each       Data          Temporaries live in a named scratch handle that the  Scoreboard unit test (scratch-handle WAW); ksw runs not
      other's raised digits.                                corruption    command writes, so the scoreboard orders them.       built yet.
R4    After a rescale a ksw uses the constants of an        Data          alpha in the key record and per-level digit          Not built yet. Planned: toy-RLWE decryption at every level
      uncut digit.                                          corruption    constants in the host's digit table.                 with dnum = 1, dnum = L and L not divisible by dnum.
R5    Reset with a store burst half written and loads       Data          Reset of the block resets interconnect and memory    ``test_reset_mid_traffic``, ``test_halt_drain_reset``, and
      outstanding decodes stale beats.                      corruption,   with it; otherwise halt, wait for idle, then reset.  an access in the first cycle after each reset.
                                                            hang
R6    An automorphism written as a scatter computes the     Data          Gather with the affine-XOR map on natural slot       Not built yet. Planned: k = 3, 5, 5^r and 2N - 1 against a
      inverse map; k = 2N - 1 hides it.                     corruption    indices, bit reversal as wiring.                     naive X^k.
R7    Per-handle poison is cleared by a write of another    Data          One poison bit per polynomial, cleared only by a     ``test_poison_per_polynomial``.
      polynomial of the same handle.                        corruption    full successful rewrite of that polynomial.
R8    Pass 2 needs N - N1 fresh twiddles per limb; a small  Missed        rp_twf with its own multiplier pool builds a limb's  ``test_ntt_busy_slots`` (N = 2^12 and 2^14, target 90%).
      multiplier pool leaves the lanes idle.                target        tables during the previous limb.
R9    Four Keccak-f rounds in one cycle do not close at     Cannot be     Two stages of two rounds per core, alternating two  Not built yet.
      360 MHz.                                              built         chunk streams.
R10   A standalone INTT spends an extra multiply per        Minor         1/2 folded into every inverse stage.                 ``test_ntt_busy_slots`` includes the INTT.
      coefficient on N^-1.
R11   The fused ModDown step is scratchpad-bound, not       Minor         Budget corrected; NTT streams first at the bank      Not built yet (ksw target run).
      lane-bound.                                                         arbiter.
R12   At layout size a 16-beat burst is 8 or 16 rows;       Minor         Buffers reserved per burst in rows.                  Load and store round trips on both layout
      reserving one row per read under-reserves.                                                                           configurations (``test_load_store_roundtrip``).
S1    A new load reuses the rows of a handle that a         Data          Each context keeps the row ranges it reads and       ``test_row_reuse_ordered`` and the rp_cmd unit test.
      running command still reads; handle numbers differ.   corruption    writes; issue blocks on any overlap.
S2    store A then load A (or the reverse) overlap on the   Data          Load and store memory ranges are compared at issue;  ``test_store_then_load_same_memory``.
      ct port and the load reads stale data.                corruption    an overlapping pair is ordered.
S3    ksw with w smaller than g hangs the credit loop.      Hang          w >= min(g, active digits) and g >= 1, else          Rule in the specification; test not built yet (ksw).
                                                                          INVALID (WINDOW) before any traffic.
S4    A descriptor read error lets later commands use       Data          Issue stops at that descriptor; in-flight commands   ``test_fetch_error_stop_resume``.
      stale handles.                                        corruption    retire; RESUME fetches it again.
S5    A one-row burst at a 64-byte-aligned address          Protocol      The DMA splits bursts at 4 KiB boundaries; bulk      rp_dma unit test (4 KiB crossing) and AXI assertion.
      crosses a 4 KiB boundary.                             violation     addresses must be 64-byte aligned (INVALID ALIGN).
S6    IDLE reads 1 while a finishing command can still      Hang of the   IDLE needs halt, no descriptor read, no context in   ``test_halt_drain_reset`` and the rp_cmd unit test.
      start a completion write.                             interconnect  flight, no completion write and no AXI transfer.
===== ===================================================== ============= ==================================================== ==========================================================
