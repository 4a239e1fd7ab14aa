==================
Design review
==================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only the requirements and the plan. A
second round of cases (S) came from a later reading of the plan. The basis conversion and scaling commands
changed the architecture (per-command conversion tables, the lane-step constant lookup, the conversion
programs), so their plan was reviewed the same way before its tests were run, which gave the rows C1 to C6. The plan of
key switching and the automorphism (the key-switching program, the window credits, the digit-constant table and
the permutation) was reviewed the same way while its units were built, which gave the rows KS1 to KS7.
The changes of this release (two conversion passes in flight with two constant slots per context, the separate
walker of loads and stores, the shared key-stream walk and the read shares of the key port) were reviewed the
same way after their tests had run, from the requirements, the two specifications, the testbench and the model,
with no RTL body read, which gave the rows RV1 to RV3. The cases of that round that the plan handles are
listed after the table. The two lane queues of this release (a walked lane queue beside the lane queue of the
programs, and the choice between them in the lane controller) were reviewed from the requirements and the
changed sections of the two specifications before their RTL was written, which gave the rows LQ1 and LQ2 and
the cases of section `Cases of the lane queues`_. The tests of that review gave the row LQ3. The plan of the
hoisted rotations (hoist, hrot and the raised handle) was reviewed from the requirements, the plan and the
specification of the key-switching program before their RTL was written, which gave the rows H1 to H6. Their
tests in ``dv/tests/test_hoist.py`` were run on the two commands as built. The plan of the integer-only path (the auxiliary base, the
extension field of a handle, the int forms of modup and tqscale and the redundant channel of the conversion
array) was reviewed from the requirements and the plan before its RTL was written, with its formulas checked
in big integers at several sizes, which gave the rows B1 to B5. The plan of composite-scaling rescale (the drop
field, the passes of the rescale program with their lift and drop areas, and its waits) was reviewed from the
requirements, the plan and the two specifications with no RTL body read, while its RTL was written and before
its tests were, which gave the rows CR1 to CR6. The plan of key decomposition (decomposed records, the T primes of a
set, the group-constant table, the paired inner product, the BOP_EXT conversion and the program of a decomposed
key) was reviewed from the requirements, the plan and the specifications of key switching, its checks and its
ordering, with no RTL body read, before its RTL was written, with its bound on T checked in big integers, which
gave the rows KD1 to KD8. The plan of limb partitioning across tiles (the tile link, its protocol, partitioned
sets and their commands) was reviewed twice from the requirements and the plan, with no RTL body read, before
its RTL was written, and its protocol was model-checked, which gave the rows TP1 to TP39; the second review
also covered the specification of the built part. The reasons behind them are in the partitioning plan.
Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. A row whose test does not exist yet says so.

The findings are listed in the following table.

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Key streams emitted first and flow-controlled by later inner-product events deadlock when the key is larger than the window (24 Q + 8 P, dnum 4).
     - Hang
     - Each key half is one stream micro-operation driven by window credits from the inner product; the key record and digit constants are fetched first.
     - ``test_ksw_window_1`` and ``test_ksw_window_2`` on both layout builds (a key of 9 and 6 limb-digits per half through windows of 1 and 2); the credit assertions ``credit_bound`` (rp_dma_stream) and ``credits_within_window`` (rp_prng_seq), which every key-switching run checks.
   * - R2
     - At N = 2^16 the scratchpad holds 16 limbs, so the largest parameter sets of the survey's Table 1 do not fit, and ksw with all digits resident does not fit at 2^14.
     - Missed requirement
     - Capacity table and scratch formula in the specification; ksw takes g and w; larger sets are partitioned across tiles later.
     - Limb-count table in the interface specification; the oversized-region check is tested (``test_invalid_reasons``). ksw at 2^14 with g = 1: ``make test-ksw-n14`` on W64 full, outside CI, passed against the model and by decryption on an earlier release (105,637 cycles, about 97 minutes of simulation); it was not run again for this release.
   * - R3
     - Two ksw sharing a scratch handle overwrite each other's raised digits.
     - Data corruption
     - Temporaries live in a named scratch handle that the command writes, so the scoreboard orders them.
     - Scoreboard unit test (scratch-handle WAW); ``test_ksw_scratch_sharing`` on both layout builds (two ksw sharing a scratch handle, then two with different ones).
   * - R4
     - After a rescale a ksw uses the constants of an uncut digit.
     - Data corruption
     - alpha in the key record and per-level digit constants in the host's digit table.
     - ``test_ksw_every_level_dnum1``, ``test_ksw_every_level_dnum_l`` and ``test_ksw_every_level_dnum2``, toy-RLWE decryption at levels 3, 2 and 1, on both layout builds.
   * - R5
     - Reset with a store burst half written and loads outstanding decodes stale beats.
     - Data corruption, hang
     - Reset of the block resets interconnect and memory with it; otherwise halt, wait for idle, then reset.
     - ``test_reset_mid_traffic``, ``test_halt_drain_reset``, and an access in the first cycle after each reset; the same tests also from a random start state (``make test-rand``, ``make test-vrand``).
   * - R6
     - An automorphism written as a scatter computes the inverse map; k = 2N - 1 hides it.
     - Data corruption
     - Gather with the affine-XOR map on natural slot indices, bit reversal as wiring.
     - ``test_auto_exponents`` and ``test_auto_decrypts`` on both layout builds (k = 1, 3, 5, 5^r, 2N - 1 and a random odd k against the model and toy-RLWE decryption to m(X^k)); the rp_auto unit test compares every permutation with a naive X^k through the transform of the specification; the model test compares the slot map with the naive substitution.
   * - R7
     - Per-handle poison is cleared by a write of another polynomial of the same handle.
     - Data corruption
     - One poison bit per polynomial, cleared only by a full successful rewrite of that polynomial.
     - ``test_poison``.
   * - R8
     - Pass 2 needs N - N1 fresh twiddles per limb; a small multiplier pool leaves the lanes idle.
     - Missed target
     - rp_twf with its own multiplier pool builds a limb's tables during the previous limb.
     - ``test_busy_slots`` (N = 2^12 and 2^14, target 90%).
   * - R9
     - Four Keccak-f rounds in one cycle do not close at 360 MHz.
     - Cannot be built
     - Two stages of two rounds per core, alternating two chunk streams.
     - ``make synth-prng-w64``: rp_prng at W64 full meets the clock by +68 ps by the synthesis estimate (the bare netlist misses it on the abort fan-out, K22); the accepted-byte rate at the worst primes by ``test_rate_worst_primes`` (``make test-prng-<build>``), 64 or more on every build, with W32 layout at exactly 64.0 over 24 stream seeds (K18).
   * - R10
     - A standalone INTT spends an extra multiply per coefficient on N^-1.
     - Minor
     - 1/2 folded into every inverse stage.
     - ``test_busy_slots`` includes the INTT.
   * - R11
     - The fused ModDown step is scratchpad-bound, not lane-bound.
     - Minor
     - Budget corrected; NTT streams first at the bank arbiter.
     - ``make test-ksw-w64-test_ksw_target_w24``: 18,960 cycles against 19,968, with the fused steps at the end of the program (K21).
   * - R12
     - At layout size a 16-beat burst is 8 or 16 rows; reserving one row per read under-reserves.
     - Minor
     - Buffers reserved per burst in rows.
     - Load and store round trips on both layout configurations (``test_load_store_roundtrip``).
   * - S1
     - A new load reuses the rows of a handle that a running command still reads; handle numbers differ.
     - Data corruption
     - Each context keeps the row ranges it reads and writes; issue blocks on any overlap.
     - ``test_memory_and_row_reuse`` and the rp_cmd unit test.
   * - S2
     - store A then load A (or the reverse) overlap on the ct port and the load reads stale data.
     - Data corruption
     - Load and store memory ranges are compared at issue; an overlapping pair is ordered.
     - ``test_memory_and_row_reuse``.
   * - S3
     - ksw with w smaller than g hangs the credit loop.
     - Hang
     - g >= 1 (checked before any traffic) and w >= min(g, active digits) (checked once the key record is read, before any other traffic), else INVALID (WINDOW).
     - ``test_ksw_checks`` on both layout builds; the record checks of the rp_cmd unit test (``make test-cmd``).
   * - S4
     - A descriptor read error lets later commands use stale handles.
     - Data corruption
     - Issue stops at that descriptor; in-flight commands retire; RESUME fetches it again.
     - ``test_fetch_error_resume``.
   * - S5
     - A one-row burst at a 64-byte-aligned address crosses a 4 KiB boundary.
     - Protocol violation
     - The DMA splits bursts at 4 KiB boundaries; bulk addresses must be 64-byte aligned (INVALID ALIGN).
     - rp_dma unit test (4 KiB crossing) and AXI assertion.
   * - S6
     - IDLE reads 1 while a finishing command can still start a completion write.
     - Hang of the interconnect
     - IDLE needs halt, no descriptor read, no context in flight, no completion write and no AXI transfer.
     - ``test_halt_drain_reset`` and the rp_cmd unit test.
   * - C1
     - The lane step of moddown and rescale in the evaluation domain reads the transformed conversion result with no wait on the transform (rescale, l = 2, one polynomial).
     - Data corruption
     - None needed in the RTL: the lane queue hands an element-wise micro-operation to the element-wise sequencer only when the transform engine is idle, which is after its last row is stored, so lane events also complete in queue order. The microarchitecture states the rule.
     - ``test_scale_smallest_eval`` on both layout builds; the moddown and rescale sweeps in the evaluation domain.
   * - C2
     - The sign of the quotient term: the pass definition said the sum minus v times corr while corr already holds the negated constant, and the exact lift of rescale had no constant for v.
     - Data corruption
     - The pass definition adds v times corr; the lift of one residue negates its reduction of q - y when v = 1, with no further constant.
     - ``make test-bconv`` (every mode against a big-integer reference); ``test_modup_sweep`` and ``test_rescale_sweep``.
   * - C3
     - A conversion program of the largest handle (3 polynomials, l = 60, k = 4 in the evaluation domain) emits about 380 lane micro-operations, more than the lane queue of 256 holds, which stalls the expander and every later command.
     - Missed requirement
     - The lane queue holds 2^ceil(log2(6 x primes per set + 3)) micro-operations (512 at full size), a whole conversion program.
     - rp_cmd unit test (``test_random_converts``) on the layout configuration; the full-size depth is a parameter, not run.
   * - C4
     - A modup waits behind a basis of another set for the shared table reader, and a conversion on a third set waits behind the modup's barrier in the conversion queue.
     - Minor
     - The rule is stated for shared units: a command on another set starts within 64 cycles on a unit it does not share, and within 64 cycles of the previous user finishing on a unit it shares.
     - ``test_scale_sets_64_cycles`` and ``test_basis_between_conversions``.
   * - C5
     - A P-flagged handle on a set with no P prime gives moddown and tqscale conversions with no source or no target.
     - Minor
     - moddown and tqscale need a set with at least one P prime (INVALID, SHAPE).
     - ``test_scale_checks`` and the rp_cmd unit test.
   * - C6
     - A table read and a store to the same memory are not ordered, so a modup after a store over its conversion table can read stale constants.
     - Minor
     - The specification leaves the order free and requires a fence between such a pair.
     - Rule in the specification; the tests fence such pairs.
   * - KS1
     - At the ksw target shape with w = g' = 3, each position's inner product frees its window only when it completes, so the stream of the next position starts late and the command takes about 21,900 cycles against 19,968.
     - Missed target
     - None in the RTL. The window of the target run holds the whole key (w = 24); a window of at least 2 g' keeps the stream one position ahead. The microarchitecture states it.
     - ``make test-perf-w64-test_ksw_window_g`` (w = g' = 3): 25,364 cycles, a miss (K21). ``make test-ksw-w64-test_ksw_target_w24`` (w = 24) and ``test_ksw_target_w9`` (w = 9) meet the target with 18,960 and 18,937 cycles.
   * - KS2
     - With g < d the next group's ModUp waits behind the previous group's inner products, and three conversion micro-operations per position fill the conversion queue of 8, so the expander stalls and the target is missed (about 20,700 cycles at g = 1).
     - Missed target
     - The conversion queue holds 32 micro-operations, the whole program of the target shape. The target run uses g = d; smaller g trades time for scratch, which the host chooses.
     - ``make test-perf-w64-test_ksw_group_1`` and ``-test_ksw_group_2`` (g = 1 and 2 at w = 24): 25,607 and 22,148 cycles, misses (K21); ``test_ksw_partial_groups`` checks the results of g < d on both layout builds.
   * - KS3
     - A load on another set after a ksw waits for the ksw's key-record read and for its program to be emitted, about 210 cycles at 200 cycles of latency, so it does not start within 64 cycles.
     - Missed requirement
     - Loads and stores are walked by a second walker of their own, and a limb-wise command may pass a ksw or auto while that command is in its set-up (key-record read). A limb-wise command that arrives after the set-up still waits for the program (known issue K20).
     - ``test_sets_behind_ksw``, ``test_sets_behind_auto`` and ``test_sets_behind_modup`` (``make test-ksw-<build>-<test>``) on both layout builds: a load, an ntt and an add on another set reach their unit within 13 cycles and start within 14 cycles of the command ahead.
   * - KS4
     - A store that overwrites a key record, a streamed key half or a digit table while a ksw reads it is not ordered, so the ksw can read new data and retire OK.
     - Data corruption
     - The specification leaves this order to the host, which must fence such a pair, as for table reads.
     - Rule in the specification; the tests fence such pairs.
   * - KS5
     - A stream that is skipping after an error still adds the credits of skipped inner products, so its counter passes the window (w = 3, abort after two limb-digits).
     - Minor
     - Credits are dropped while a stream skips, in the key-stream walk (rp_key_walk) that rp_dma_stream and rp_prng_seq share, and a stream that starts to skip skips to its end.
     - ``make formal-credits``: credits never above w and none lost or made while a stream runs, proved unbounded; the credit assertions of rp_key_walk in ``test_ksw_key_error`` and ``test_ksw_ecc_error`` and in the abort tests of the rp_dma and rp_prng unit testbenches.
   * - KS6
     - After an error the remaining digit-constant reads of the ksw still go to memory.
     - Minor
     - A skipped CSR_DIGIT completes at once without a read.
     - ``test_review_no_digit_read_after_error`` (``make test-review-w64_layout-test_review_no_digit_read_after_error``): an SLVERR on the digit-table block of digit 0 at l = 3, dnum 3, g = 1; the block of digit 2, fetched after the error, is never read. Digit 1 takes the second constant slot and may be read before the error reaches the command.
   * - KS7
     - A key record with a pointer that is not 64-byte aligned gives misaligned bursts that can cross 4 KiB.
     - Minor (possible hang)
     - Bits [5:0] of both pointers are ignored (specification and rp_cmd_ksw_setup).
     - ``test_ksw_unaligned_pointers`` on both layout builds (both pointers off by some bytes, the result checked against the model and by decryption, and every burst by the AXI address checks of the testbench).
   * - RV1
     - At 500 cycles of read latency the key stream of a ksw whose window holds the whole key (W64 layout, l = 2, dnum 3, g = 1, w = 6, 768 beats) arrives at 0.938 beats per cycle, against 0.988 for a ct load of the same size and the 0.98 that the ct port is held to (W32 layout, l = 2, w = 8, 512 beats: 0.931 against 1.000). The stream may hold only 30 of the 32 reads, because one each is reserved for table and record reads, so it covers about 464 cycles of latency instead of the 500 that the requirements give the 32 reads.
     - Missed target
     - Fixed. The key port holds its table and record reserves on top of the stream's 32 reads (34 outstanding), so the stream keeps 32. A chunk slot of the load engine is held from its read address until the last row of its chunk leaves the buffer, a few cycles longer than the read's credit, and longer while rows wait for the scratchpad. With 32 slots the W64 layout stream waited for a slot in 750 cycles, 191 of them with only 29 to 31 reads held, while the key port's scratchpad writes waited 202 cycles for a grant. The key port's load engine now has 64 chunk slots, the slot round trip at 500 cycles of latency over the chunk time rounded up to a power of two (microarchitecture, section DMA). In the same run it never waited for a slot, held at most 35 and kept 32 reads in flight for 722 cycles (561 before). The slot and read figures come from the simulator's view of the engine's counters, sampled every cycle by a probe that is not part of the suite. W64 layout reaches 0.990 (ct 0.988) and W32 layout 0.998 (ct 1.000), whose 32 reads cover the whole key.
     - ``test_review_stream_rate_500`` (``make test-review-w64_layout-test_review_stream_rate_500``, ``make test-review-w32_layout-test_review_stream_rate_500``), passing on both layout builds. CI runs the W64 layout copy.
   * - RV2
     - ksw on set 0 (l = 2, dnum 3, g = 1, w = 1, 200 cycles of latency), then seven loads on set 1 that pass it in its set-up, then ntt on set 2. The loads finish at once but retire only after the ksw, so the ksw and the loads hold all eight contexts, and the ntt issues 2 cycles after the ksw retires, 16,134 cycles after the load before it (18,470 on W32 layout), against 64. With six loads the ntt starts 7 cycles after the last load. The passing rule therefore covers at most seven commands behind a key switch.
     - Missed target
     - Fixed. A command frees its context and scoreboard footprint when its last micro-operation has completed, applies its poison update to the handle table then, and waits for its turn in an in-order retirement queue of 16 slots. The command unit has 16 contexts, as many as the fetch window holds, and gives the first eight, which have constant slots in the conversion array, to conversions and key switches first and to other commands last (microarchitecture, section Contexts and retirement). In this case the ksw takes context 0 and the loads and the ntt take upper contexts, so the ntt starts 7 cycles after the last load on both layout builds, against 301 (W64 layout) and 237 (W32 layout) cycles with eight contexts. Two limits remain. A ninth conversion or key switch in flight waits for one of the first eight contexts, and a command behind 15 unretired commands waits for the fetch window of 16, that is for the oldest of them to retire.
     - ``test_review_eighth_behind_ksw`` (``make test-review-w64_layout-test_review_eighth_behind_ksw``, ``make test-review-w32_layout-test_review_eighth_behind_ksw``), passing on both layout builds.
   * - RV3
     - ksw on set 0 (as in RV2), then load h5 and store h5 on set 1. The load passes the ksw and finishes, but the store conflicts with it and a conflict lasts until retirement, which for the load comes after the ksw. The store starts 16,174 cycles after the load (18,509 on W32 layout) against 344 (280) without the ksw, 5 cycles after the ksw retires, although it shares no unit with the ksw. The ordering rules require this wait, and the rule that a command on a resident set never waits for another set's use outside a shared unit forbids it, so the passing rule helps only commands that depend on nothing that passed.
     - Missed target
     - Fixed by the change of RV2. The load frees its footprint when it finishes, so the store starts 343 cycles after the load behind the ksw, as it does alone, on W64 layout (279 on W32 layout).
     - ``test_review_dependent_behind_ksw`` (``make test-review-w64_layout-test_review_dependent_behind_ksw``, ``make test-review-w32_layout-test_review_dependent_behind_ksw``), passing on both layout builds.
   * - LQ1
     - A ksw on set 0 whose step 4b transforms are being dispatched, and an add on set 1 of c = 2, l = 6 (12 element-wise micro-operations) written during it. By the first rules the turn passed at every dispatch and a preferred head that waited for a hand-over stopped the other queue, so each limb of the add cost a drain of the transform engine and one of the element-wise sequencer: 24 hand-overs where the single lane queue needed two, about 4,800 cycles at the ksw target against its margin of 1,008. A walked ntt beside the copies of step 4a' or the fused step broke them up the same way.
     - Missed target
     - Fixed before the RTL was written. The turn picks only between two eligible candidates. The sub-unit that had the last dispatch keeps the lanes while a candidate for it is there, and a candidate for the other sub-unit waits until the active queue has no eligible candidate or until it has waited 2,048 cycles (``HANDOVER_WAIT``), after which the active sub-unit drains and the waiting candidate goes (microarchitecture, section Lane queues). A walked run costs two hand-overs.
     - ``test_lanes_handover_runs`` in ``dv/tests/test_review_lanes.py`` (the ksw alone, then three walked adds of 6 limbs written during it, which must retire no later than alone plus, per add, its own time and two drains, plus 64 cycles). It passed on W64 layout on a copy of this branch with that test file: the ksw took 16,775 cycles with the adds against 14,758 alone and a bound of 24,218. On W32 layout it passed with 20,049 against 16,917 alone and a bound of 27,556. The test file is not on this branch.
   * - LQ2
     - A ksw on set 0 with a program longer than the queues, then a moddown on set 2, then ntt h5 on set 1 and store h5. The expander took jobs in issue order and let only walked jobs pass a key switch, so the moddown was taken with the last push of the ksw program and pushed into the full lane queue, and the ntt was walked only after the moddown's last push. It waited for 2 l + k lane micro-operations of the ksw (about 4,500 cycles at l = 3, k = 1 on W64 layout) and for any full queue that the moddown pushes to.
     - Missed target
     - Fixed before the RTL was written. Transforms and element-wise commands have a job queue and a walker of their own in rp_cmd, beside those of loads and stores, and push only into the walked lane queue, so they pass every conversion and key switch in expansion as well as on the lanes. The expander keeps only basis among the walked commands (microarchitecture, section Expansion).
     - ``test_lanes_behind_conversion_after_ksw`` in ``dv/tests/test_review_lanes.py`` (the time from the ntt's issue to the issue of the store that reads its result, against three times the ntt alone plus 64 cycles). It passed on both layout builds on a copy of this branch with that test file: 982 cycles against 977 alone and a bound of 2,995 on W64 layout, 1,002 against 975 and 2,989 on W32 layout.
   * - LQ3
     - basis of set 2 (10 Q primes) and of set 1, load h10 (set 2, l = 10, evaluation domain) and load h5 (set 1, one limb), then modup h11 h10, whose program begins with 10 lane INTTs without a wait, and 200 cycles later ntt h5 and store h5. The transform engine accepts up to 16 transforms, so the modup's INTTs were all dispatched before the walked ntt arrived, and the ntt ended 7,561 cycles after its issue against 977 alone and a bound of alone plus two one-limb transforms (2,995). The choice between the heads happens at dispatch and not on the lanes.
     - Missed target
     - Partly fixed. A candidate of the program lane queue is dispatched only while its sub-unit holds fewer than three micro-operations that have not completed (``PROG_AHEAD``), so a walked transform waits behind at most three program transforms (microarchitecture, section Lane queues). The ntt now ends 3,113 cycles after its issue on W64 layout, 118 above the bound, and 2,810 on W32 layout, within its bound of 2,989. With two the bound is met by the same reasoning, but the ksw target rose from 18,962 to 22,215 cycles, above its 19,968 (``make test-ksw-w64-test_ksw_target_w24``), while three and four keep 18,962.
     - ``test_lanes_engine_backlog`` in ``dv/tests/test_review_lanes.py``, run on both layout builds on a copy of this branch with that test file. It fails by 118 cycles on W64 layout, which stays a known failure, and passes on W32 layout.
   * - H1
     - hrot with its dst_row or scratch_row inside digit 2 of r passes the checks that it takes from auto, overwrites r before the Q positions of that digit are permuted, and retires OK. Every later hrot on r reads the damaged digits.
     - Data corruption
     - The dst and scratch regions of hrot must not overlap the region of r, and its dst and scratch handles must differ from r (INVALID, OVERLAP; interface, section Hoisted rotations).
     - ``test_hoist_checks``: hrot with dst or scratch over digit 0, over the last digit in use, over its P limb and over the unwritten digit of r retires INVALID (OVERLAP), and an hrot on r with another key of the same dnum and alpha then decrypts. ``test_hoist_rows_in_flight`` (W32 layout): a load of another handle into the P limb of r behind four hrot on r starts after all four. Both pass on the layout builds where they run (``make test-hoist-<build>-<test>``).
   * - H2
     - An inner product of all d digits per position, with the window checked as w >= min(g, d): at d = 3, g = 2 and w = 2 the stream waits for a credit and the inner product for limb-digit 2, and the key and conversion queues stop for every command.
     - Hang
     - hrot runs groups of g with partial sums and streams in the order of ksw, so the window rule of ksw holds with d taken from r.
     - ``test_hoist_groups``: on W32 layout d = 3 with g = 1, g = d and g = 2, on W64 layout d = 2 with g = 1 and g = d, each at w = min(g, d), decrypts, and ``test_hoist_check_shapes`` checks that w < min(g, d) retires INVALID (WINDOW) after the record read. The credit assertions of the streams are part of the RTL, not of the test. Both pass on both layout builds.
   * - H3
     - d above the build's largest group (W64 full, N = 2^11, 17 Q primes and 1 P prime, alpha 1) has no inner product that takes all its digits.
     - Cannot be built
     - Groups with partial sums, as in H2.
     - ``test_hoist_digits_above_group`` (W32 layout): d = 5, above the largest group of 4 of the layout builds, with g = 1, decrypts. It passes on W32 layout.
   * - H4
     - The size d (l + k) of r depends on alpha, which is read after issue. Sized from dnum alone it can be too small, and at N = 2^16 its row count wraps a 16-bit sum and passes REGION.
     - Data corruption
     - The region, its checks and its scoreboard footprint are taken at decode as dnum (l + k) limbs, with the end computed without overflow, and d and alpha are written into the handle table when the hoist frees its context.
     - ``test_hoist_region``: a hoist past the last row, and one of dnum 128 at N = 2^12 whose row count wraps a 16-bit sum to its base, retire INVALID (REGION); a key of dnum 3 at l = 1 gives d = 1, an hrot with dst over the unwritten digits retires INVALID (OVERLAP), and the hrot decrypts. ``test_hoist_n16_region`` runs the N = 2^16 case on the full-size builds: regions of dnum 2 past the last row, of a dnum whose region ends exactly 2^16 rows above its base and of dnum 255 retire INVALID (REGION), and a region that fits retires POISONED on a source whose load failed. ``test_hoist_region`` passes on both layout builds and ``test_hoist_n16_region`` on W64 full and W32 full (``make test-hoist-w64-test_hoist_n16_region``, ``make test-hoist-w32-test_hoist_n16_region``).
   * - H5
     - A double-bit error in r fails the first hrot with ECC_ERROR. r is not poisoned, so every later hrot fails the same way, against a plan that said the other rotations are unaffected.
     - Minor
     - Stated: every hrot that reads the word retires ECC_ERROR with its destination poisoned, and the host runs the hoist again.
     - ``test_hoist_ecc_raised``: a double error armed late in a hoist lands in r, two hrot both retire ECC_ERROR, and a hoist again and an hrot then retire OK and decrypt. The first trial (the arm at 0.97 of the hoist's time alone) placed the word in r on both layout builds. It passes on both layout builds.
   * - H6
     - load over r was both INVALID and a replacement, and the DNUM check compared L, which r does not keep.
     - Minor
     - Every command that creates a handle at r's number replaces r, load included, and hrot compares the dnum and alpha of its key with those of r.
     - ``test_hoist_checks``: a load at r's number replaces it, so an hrot on it retires INVALID (SHAPE), and an hrot with a key of another alpha retires INVALID (DNUM). ``test_hoist_checks`` also runs a key of r's alpha with another dnum (DNUM), and ``test_hoist_check_shapes`` a key of r's dnum and alpha below the level (LEVEL). Both pass on both layout builds.
   * - B1
     - A BFV library with 4 Q primes, one special prime for relinearization and an auxiliary base of 5 primes: with the auxiliary base taken as the set's P, ksw raises to it and divides by it, so the library's relinearization keys over Q and its special prime do not apply, and the key stream grows from 2 to 7 P limbs per digit.
     - Cannot be used
     - A set carries an auxiliary base A after its P primes, a handle carries an extension (none, P or A), and ksw and the HPS commands keep P (interface, section Integer basis extension and scaling).
     - ``test_bfv_multiply`` (``make test-behz-bfv-<build>-test_bfv_multiply``): two ciphertexts are lifted by modup int, transformed, multiplied with mul and mac, transformed back, scaled by tqscale int and relinearized by ksw with keys over Q and P, and the result decrypts to m1 m2 mod t, on both layout builds. ``test_behz_invalid``: a Q and A handle as the source of ksw, moddown and HPS tqscale, and an add of a Q and P handle with a Q and A handle, retire INVALID (SHAPE), on both layout builds.
   * - B2
     - A v buffer of one word with a zero sign for the HPS passes cannot hold the signed t/q quotient, whose magnitude reaches L q_max / 2 (about 2^32.6 at W32, L = 6 and 31-bit primes) and is negative for half the coefficients.
     - Data corruption
     - The HPS passes keep their quotient terms. Only the integer passes use the redundant v, a full word with its sign.
     - ``test_int_mixed`` of ``make test-bconv-<build>``: HPS t/q passes alternate with integer passes of other contexts in the array, on both layout builds. Every existing conversion unit case passes unchanged, and the HPS pass cycle counts of the microarchitecture tables are unchanged. HPS tqscale exactness: see the exactness count in the verification document.
   * - B3
     - With a look-ahead across micro-operations, a ksw then a modup int of an evaluation-domain handle hangs: the lift's block-0 channel runs inside the ModDown pass and needs the lift's INTT, which waits behind the NTT of the ModDown output, which waits for the ModDown pass.
     - Hang
     - The look-ahead stays inside one pass. Block 0 of every pass computes its channel first and waits for it.
     - ``test_mix_ksw_then_int`` (``make test-behz-bfv-<build>-test_mix_ksw_then_int``): a ksw followed at once by an evaluation-domain modup int, and by tqscale int, under the testbench watchdog, on both layout builds. The assertion ``ahead_within_pass`` of rp_bconv_term checks in every simulation that no channel runs for a block of another pass. The random error streams of seeds 10 and 11 mix ksw and the int forms.
   * - B4
     - The int tables were said to queue behind a key stream, so a tqscale int on another set would wait about 20,000 cycles behind a ksw.
     - None
     - No change. Table reads have a read reserve of their own on ``key``.
     - ``test_mix_tqscale_during_ksw``: a tqscale int on set 2 written during a ksw on set 1 starts 7 cycles after the ksw and reads its six table beats while the key stream runs, on both layout builds.
   * - B5
     - The integer results are not the HPS results: tqscale int returns floor(t x / Q) - u with u in [0, L), and modup int at e = 16 and l = 6 returned x_c + Q for 4 of 10^5 coefficients. A check against the formula alone repeats the steps of the model and is not an independent source.
     - Minor
     - The specification states both deviations and their bounds with their proof. The tests also check, from CRT-reconstructed integers, that c' is congruent to x with \|c'\| within its bound and that the tqscale int result lies in [round(t X / Q) - L, round(t X / Q)].
     - The top-level cases of ``dv/tests/test_behz.py`` apply both checks to every stored result beside the model. The exactness count of both int commands on the Table 1 sets is given in the verification document.
   * - CR1
     - The plan stated the result of a rescale by d primes as d successive roundings and said it differs in general from one rounding by the product of the d primes, which gave a verifier no exact value to check. For odd divisors the two are equal: with y / b = n + f and f < 1/2, y lies below the half-integer b n + b / 2, so round(y) / b stays below n + 1/2.
     - Spec gap
     - The specification gives the result as [round(x / (q_{l-d} ... q_{l-1}))]_{q_i} with no guard band, and says that it equals d single-prime rescales.
     - ``test_rescale_composite_sweep`` (``make test-scale-w64_layout-test_rescale_composite_sweep``): d = 2, 3 and l - 1 in both domains for 1 to 3 polynomials against one rounding by the product from CRT-reconstructed integers and against the model, passed on W64 layout. The model's own tests (``make test-model``) check the iterated RNS path against one rounding at the edges. The exactness count of composite rescale is given in the verification document.
   * - CR2
     - Pass 1 of c = 1, l = 4, d = 2 in the coefficient domain lifts the drop-area limb of q_2 into two targets. A LIFT that carried the handle's level would lift with q_3 into three targets and return a wrong dst with status OK. The plan gave neither the level of each LIFT nor the rows of each step.
     - Data corruption
     - The LIFT of pass t carries level m + 1, and the microarchitecture gives the rows of every step and the scratch layout of the lift and drop areas.
     - ``test_rescale_composite`` of ``make test-cmd`` checks every micro-operation of each pass (rows, prime, constant index, level of the LIFT, waits and last) for d = 2, 3 and l - 1 in both domains with random unit delays, and ``test_rescale_largest`` the 12,285 lane micro-operations of c = 3, l = 64, d = 63. ``test_rescale_composite_sweep`` checks the results at the top level on W64 layout.
   * - CR3
     - A basis on another set behind a composite rescale of c = 2, l = 40, d = 4 in the evaluation domain waits until all but about 514 of its 608 lane micro-operations have been dispatched, because the expander took a later job only with a program's last push. The requirement is a start within 64 cycles.
     - Missed requirement
     - The expander walks a later basis while a conversion program runs, as it does beside a key switch, and the program resumes after the walker's last push.
     - ``test_rescale_composite_basis_64``: a basis on another set behind the longest composite rescale that fits W64 layout finishes its table read 7 cycles later than alone, against 64 (185 on the RTL before the change). ``test_rescale_beside_basis`` of ``make test-cmd`` checks that the basis is walked in mid-program and that the program resumes with its waits intact.
   * - CR4
     - Word 3 bits [31:24] were ignored by every command, so a host could leave a stale byte there. With 0x05 a rescale at l = 4 would retire INVALID (LEVEL) where it retired OK, and at l = 8 it would drop five primes.
     - Wrong status
     - VERSION becomes 0x00010100, and the specification reserves every unlisted descriptor bit as 0 and names the version that gives the byte its use.
     - ``test_registers`` on both layout builds reads VERSION 0x00010100, and ``make test-csr`` checks the register header, which gives the drop field, against the specification and the RTL.
   * - CR5
     - An uncorrectable error aimed at the drop area of c = 1, l = 3, d = 2 cannot be placed, because ECC_INJECT acts on the next row write of any requester, and an error planted before the command is overwritten before it is read.
     - Minor
     - No change to the design. The test arms the injection while the composite rescale is the only command in flight and checks the error rules for whichever of its row writes was hit.
     - ``test_rescale_composite_ecc``: the injection armed at six points of a composite rescale gave ECC_ERROR with ECC_UNCORR = 1 at five and, at the last, an OK rescale whose store of dst then retired ECC_ERROR; a later command retires OK. Passed on W64 layout.
   * - CR6
     - The tables of the specification still described d = 1, and with the old scratch span a load at scratch_row + 3 limbs beside c = 1, l = 4, d = 3 would pass the scoreboard and overwrite the drop area. The evaluation-domain pass repeats a group of three steps, where the plan allowed two.
     - Spec gap
     - The descriptor, opcode, check, result, constant and scratch tables give d, and the scoreboard footprint and the REGION and OVERLAP checks use the scratch span l + d - 2 or l + d - 1. The program repeats groups of up to three steps.
     - ``test_rescale_composite_checks``: LEVEL at d = l and d = 255, d = l - 1 accepted, REGION with the scratch region ending at the last row and one limb past it in both domains, and OVERLAP of a scratch region that only the span of d primes reaches, passed on W64 layout and as INVALID (BUILD) on W32 layout. ``test_rescale_checks`` of ``make test-cmd`` checks the same spans in the command unit.
   * - KD1
     - An evaluation-domain ksw with a decomposed key, l = 6, alpha = 2: the conversion of digit 0 to the T primes carried only the wait on its constant read, so it could read X while the inverse transform of q_1 was still writing it, and every auto has an evaluation-domain X too. r_0, both sums and the whole result would be wrong with status OK.
     - Data corruption
     - The conversion of digit j waits for the lane count of the inverse transform of its last prime, as the hybrid digit conversion does.
     - ``test_klss_busy_lanes`` (``make test-klss-<build>-test_klss_busy_lanes``): an evaluation-domain ksw behind six transforms on another set, and on W32 layout auto in both domains, against the model and by toy-RLWE decryption, passed on both layout builds. The hazard checker of the command unit bench (``test_klss_expansion`` and ``test_klss_program_hazards`` of ``make test-cmd``) finds every planted removal of the wait.
   * - KD2
     - Each group block of constants serves two conversions (half 0 and half 1) on one constant slot. A rule that let read c wait for "the conversion that used its slot two reads before" allowed it to wait for the half-0 pass, and with three or more key groups it overwrote the slot while the half-1 pass still read it, so s_1 modulo the P primes was wrong.
     - Data corruption
     - Read c waits for the last conversion that uses the slot of read c - 2: the conversion of a digit block, or the half-1 conversion of a group block.
     - ``test_klss_groups``: d = 1 with four and six key groups, passed on both layout builds. The hazard checker of ``make test-cmd`` requires each fetch to wait for exactly the last conversion of the fetch two before.
   * - KD3
     - A record with beta = 255, r' = 30, L = 15, k = 1 passed every check, and its group stride of 7,936 words put the Q-group block of level 14 over the P-group block of level 15, so no table could serve both levels.
     - Minor
     - beta > max(L, k) retires DNUM, so an entry holds at most 3,072 words.
     - ``test_klss_checks`` on both layout builds and ``test_klss_checks`` of ``make test-cmd``: beta = max(L, k) + 1 retires DNUM.
   * - KD4
     - The stream and the inner products of a decomposed key reach field values that the hybrid checks never allow (a digit group of 2 d up to 32, p_count up to 127, a credit of 2 d per inner product). A counter sized to the hybrid range would wrap and return too few credits, so the stream would stop at its window.
     - Hang
     - The plan lists the range of every field on the path, and each counter of the stream walk, the inner-product read and the credit return holds it.
     - ``test_klss_largest`` of ``make test-cmd`` (W64 full: a stream group of 32, 126 key positions, a window of 254 and 4,032 stream events), ``test_stream_decomposed`` of ``make test-dma``, ``test_paired_inner_product`` of ``make test-scale-unit-<build>`` (window 254, slot 252, credits of skipped inner products), and ``test_klss_record_wide`` on the full-size builds (K' = 126 passes, K' = 128 retires DNUM), which runs outside CI.
   * - KD5
     - A store over a group-constant table followed by a ksw with that table and no fence: the specification did not say which data the group blocks read.
     - Spec gap
     - The group-constant table and the decomposed key image join the reads whose order against a store is free, so the host separates them with a fence.
     - ``test_klss_store_fence``: a store over the group-constant table, a fence and a ksw that then reads the new table, passed on both layout builds.
   * - KD6
     - W64 layout holds 32 limbs at N = 2^10, and a decomposed ksw with a cut digit (d >= 2) needs at least 36, so a test plan on both layout builds could not run the corner case of a limb count not divisible by dnum there.
     - Missed requirement
     - The cut-digit, auto with c = 3 and dnum-not-dividing cases run on W32 layout, which holds 64 limbs; the small shapes run on both.
     - ``test_klss_every_level_dnum2`` (cut digit, d = 2, beta = 3) and ``test_klss_auto_c3_coef`` run on W32 layout, and the shapes of ``test_klss_c1_coef`` to ``test_klss_c3_eval`` on both layout builds, all passed.
   * - KD7
     - hoist accepted a record with beta = 0 and r' = 3 that ksw refused, so one record was judged two ways.
     - Minor
     - A record with only one of beta and r' at 0 is malformed, and hoist and hrot refuse a record with either other than 0 (DNUM).
     - ``test_klss_hoist_records``: hoist and hrot with a decomposed record and with one of beta and r' at 0 retire DNUM, passed on both layout builds.
   * - KD8
     - The plan did not say where the key image starts or that its words are canonical, so a host could not build it from the text alone.
     - Spec gap
     - Record word 0 is the image address (bits [5:0] ignored), and every word is canonical.
     - ``test_klss_unaligned_pointers``: a record whose image and table addresses have bits [5:0] set, with the image apart from the record, passed on both layout builds.
   * - TP1
     - A READY per exchange: one ksw at T = 2 with dnum 8 sends 20, the table of 16 per peer fills, the 17th waits at the head of an input buffer and the DATA of an older command waits behind it.
     - Hang
     - One READY per command and peer, in a table indexed by n mod 16, replaced by the counts of TP21.
     - Replaced by TP21, whose tests cover it.
   * - TP2
     - A limb sent as one message is 8,192 flits against an input buffer of 34, so the bubble rule never lets it in, and as wormhole traffic three two-hop sends at T = 3 close a cycle of full buffers.
     - Hang
     - Packets of at most one row under virtual cut-through with credits, injection with two free slots.
     - ``test_backpressure``, ``test_ce6_stalled_write``, ``test_ce8_all_to_all`` and ``test_throughput`` of ``make test-link``, and the bounded proof ``make formal-link`` (credits, no overflow, nothing lost or duplicated).
   * - TP3
     - A broadcast forwarded back to its source doubles the load of every link at T = 2.
     - Minor
     - Tile (source - 1) mod T does not forward it.
     - ``test_broadcast_each_tile`` of ``make test-link``; the link monitor of every ``make test-part-<build>`` case refuses a broadcast that comes back to its source.
   * - TP4
     - One count of link events per context: at T = 3 the digit of tile 2 arrives first and satisfies the wait of the conversion of tile 0's digit, which reads unwritten rows.
     - Data corruption
     - Counts per context and source tile, and exchanges sent in the receiver's order.
     - ``test_uneven_owners`` and ``test_ce7_rows_before_event`` of ``make test-link``; ``test_rescale`` of ``make test-part-w64_layout`` with the dropped primes on different tiles; the hazard checker of ``test_part_rescale`` in ``make test-cmd``.
   * - TP5
     - No rows were reserved for received data, so a broadcast digit lands on the copy of x that the tile's own digits still read.
     - Data corruption
     - A receive region with one slot per exchange, counted in the region checks and the conflicts.
     - As TP19.
   * - TP6
     - A tile whose key record read fails retires MEM_ERROR before it knows alpha, sends nothing, and its peers wait for ever.
     - Hang
     - The exchange list comes from the descriptor and the set, and READY carries OK or FAILED.
     - The rescale list comes from the descriptor and the set (``test_part_rescale`` of ``make test-cmd``); the key-record case belongs to ksw, which is not built on partitioned sets (K52).
   * - TP7
     - Region checks on own limb counts: with uneven shares one tile retires INVALID (REGION) and the other waits for its READY.
     - Hang
     - The checks use the largest share, and the link side of a failed command still runs.
     - ``test_refused`` of ``make test-part-<build>`` and ``test_part_checks`` of ``make test-cmd``.
   * - TP8
     - A tile aborts a ksw after its READY, frees its rows to a load, and the peer's late DATA overwrites the loaded handle.
     - Data corruption
     - Link accounting ignores the skip of an aborted context, which completes only after every expected packet; late packets are discarded.
     - ``test_aborted_mid_send`` and ``test_ce5_aborted_receiver`` of ``make test-link``; ``test_ecc_owner`` of ``make test-part-w64_layout``.
   * - TP9
     - An uncorrectable word found after the header of a limb has gone out cannot be signalled.
     - Data corruption
     - Poison per packet, with each row read and checked before its header goes out.
     - ``test_uncorrectable_row`` of ``make test-link``; ``test_ecc_owner`` of ``make test-part-w64_layout``.
   * - TP10
     - A reset of one tile in mid-packet leaves its neighbours parsing tail flits as headers.
     - Missed requirement
     - A link-up signal, discarded partial packets, peers retiring their exchanging commands, and a common re-enable.
     - ``test_reset_and_restart`` and ``test_short_reset_credits`` of ``make test-link``; ``test_reset_one_tile`` of ``make test-part-w64_layout``.
   * - TP11
     - HALT written to two tiles at different times leaves one waiting for a command the other never fetches.
     - Hang
     - HALT_AT gives every tile the same last sequence number.
     - ``test_halt_at`` of ``make test-part-<build>``; ``test_halt_at`` and ``test_halt_at_issue`` of ``make test-cmd``.
   * - TP12
     - A command written to one ring only pairs the exchanges of different commands silently.
     - Minor
     - A descriptor tag in every packet, a protocol error on mismatch, and a partition sequence base.
     - ``test_one_ring_only`` of ``make test-part-w64_layout``; ``test_protocol_wrong_tag`` of ``make test-link``; ``test_part_sequence`` of ``make test-cmd``.
   * - TP13
     - Capacity: at N = 2^16 a ciphertext of 32 Q and 4 P primes takes 32 own limbs per tile at T = 2 and the whole 16-limb tile at T = 4, and a ksw needs 148 to 154 limbs per tile at T = 2 and 81 to 90 at T = 4. Because the P sums, the window and the received digit rows are repeated on every tile, even T = 32 needs 25.
     - Missed requirement
     - Open. The per-tile working set must shrink (for example the ModDown extension made by the P owners and scattered, so the P sums are not repeated) or the working rows must stream through the DMA, which changes the resident-handle model. The plan then gives a limb budget per command and T.
     - None: the commands it bounds are not built (K52).
   * - TP14
     - An exact fraction sum over 16 sources needs 132 bits, and sending it as 128 bits drops the integer part: 79,876 of 80,000 P residues wrong at T = 2 in big integers.
     - Data corruption
     - The fraction is sent exactly and its integer part folded into the residues; then 0 of 80,000 differ from one tile.
     - None in the RTL: modup is not built on partitioned sets (K52); the fold was checked in big integers by the review.
   * - TP15
     - The theta partial of tqscale reaches 191 bits, and two words lose its integer part (20,000 of 20,000 residues wrong); in W32 even the fraction needs four words.
     - Data corruption
     - The same fold, with 4 + n_b words per coefficient in W32.
     - None in the RTL: tqscale is not built on partitioned sets (K52); checked in big integers by the review.
   * - TP16
     - tqscale gives a result in Q, which needs terms of the P residues that the plan did not exchange.
     - Missed requirement
     - A broadcast of the scaled P limbs, as in moddown.
     - None: tqscale is not built on partitioned sets (K52).
   * - TP17
     - modup and tqscale at T = 4 put 294,912 flits on the busiest link against 65,536 to 196,608 cycles of compute per tile.
     - Minor
     - The partial sums are reduced along the ring, 98,304 flits per link with the P primes on one tile.
     - None: modup and tqscale are not built on partitioned sets (K52).
   * - TP18
     - A digit must lie in one tile's share, so dnum = 1, a corner case of the requirements, fails on every partitioned set, and alpha = 3 fails equal shares of 16.
     - Minor
     - The limit is stated, and shares are chosen at basis time as multiples of the keys' alpha; a straddling digit would need the partial-sum scheme.
     - None: ksw is not built on partitioned sets (K52).
   * - TP19
     - A rescale on T = 4 with one prime per tile has a one-tile scratch of 0 limbs, so scratch_row is ignored and the received limb of q_3 lands on the source handle at row 0, or past the last row, or on a load that nothing orders against it.
     - Data corruption
     - The scratch region of a partitioned rescale is c s' + d c limbs with the receive region last, checked for REGION and OVERLAP and written for the conflicts.
     - ``test_part_checks`` and ``test_part_rescale_one_prime`` of ``make test-cmd`` (REGION and OVERLAP of the whole region, four tiles of one prime each); ``test_rescale`` and ``test_refused`` of ``make test-part-w64_layout``.
   * - TP20
     - A tile reset in mid-rescale leaves its peer's destination half written and unpoisoned, and a later store of it retires OK.
     - Data corruption
     - LINK_ERROR poisons every polynomial the command writes.
     - ``test_part_rescale_errors`` of ``make test-cmd``; ``test_reset_one_tile`` and ``test_disable_one_tile`` of ``make test-part-w64_layout``.
   * - TP21
     - A broadcast READY(0) is kept by a tile that sends nothing in command 0; sixteen commands later that tile finds it in the same entry and sends the packets of command 16 before its peer has issued it, and the peer discards them and waits for ever.
     - Hang
     - READY carries no status; a sender counts the READYs of each peer in the order of the commands that exchange and sends those of ordinal e after e + 1 READYs from every peer.
     - ``test_stale_ready_counts`` and ``test_ce2_ready_counts_by_ordinal`` of ``make test-link``; ``test_restart_stale_ready`` of ``make test-part-w64_layout``; ``make model`` (the message model with READY counts, and ``model-ce9`` for the old table).
   * - TP22
     - A poisoned packet has no data flits and is never written, so an exchange whose last packet is poisoned is never counted received.
     - Hang
     - A poisoned packet counts when it reaches the head of the input buffer, after every earlier packet is written (CE10).
     - ``test_poisoned_source`` and ``test_ce3_poisoned_broadcast_source`` of ``make test-link``; ``test_poison_one_tile`` and ``test_failed_broadcast_source`` of ``make test-part-w64_layout``; ``model-ce10``.
   * - TP23
     - A protocol error retires its command LINK_ERROR, but the discarded exchange never arrives, so the command never completes.
     - Hang
     - A protocol error takes the tile's link down, which ends every exchange on every tile.
     - ``test_protocol_wrong_tag``, ``test_protocol_unexpected_exchange``, ``test_protocol_no_context`` and ``test_protocol_flit_count`` of ``make test-link``; ``test_one_ring_only`` of ``make test-part-w64_layout``.
   * - TP24
     - Clearing ENABLE on one tile first leaves its own exchanges open, because only going down ends them, so it never drains for the restart.
     - Hang
     - Clearing ENABLE ends the exchanges in flight as going down does.
     - ``test_enable_cleared_mid_exchange`` of ``make test-link``; ``test_disable_one_tile`` of ``make test-part-w64_layout``.
   * - TP25
     - HALT_AT as a fetch limit stops one tile with fetched descriptors below HALT_AT unissued while another waits for their READYs.
     - Hang
     - HALT_AT acts at issue: every descriptor below it issues and retires, and one fetched at or above it is fetched again later.
     - ``test_halt_at`` of ``make test-part-<build>``; ``test_halt_at_issue`` of ``make test-cmd``.
   * - TP26
     - n counted over fetches shifts on a tile that fetches descriptors again after a fetch error, so its READYs and packets pair with other commands.
     - Hang
     - n follows the descriptor index from RETIRED at ENABLE.
     - ``test_part_sequence`` of ``make test-cmd`` (a fetch error and RESUME on a rescale).
   * - TP27
     - Credits and flits that arrive in the first cycles after a short reset are counted, so the tile later holds four credits for a buffer of two packets.
     - Missed requirement
     - The link ports drive 0 and ignore their inputs in reset, while disabled and while down, and a tile that goes down returns no credits.
     - ``test_short_reset_credits`` of ``make test-link``.
   * - TP28
     - A descriptor that differs between rings so that one tile retires INVALID and sends no READY leaves the other waiting with no report.
     - Minor
     - None in this release: the READY tag is not checked and the wait is reported only by the host's own time-out (K52).
     - None (K52).
   * - TP29
     - T above 64 passes the basis checks and tile 63 reads a share byte of the P words.
     - Minor
     - Basis fails INVALID (SET) for T above 64, and TILE.COUNT acts as 64 above it.
     - The partitioned-basis cases of ``make test-csr``; ``test_basis`` of ``make test-part-<build>``.
   * - TP30
     - The ksw budget counts one received digit, but every digit has its own receive slot and no flow control, so every tile still receives all of x (41 to 45 limbs against 16 at N = 2^16).
     - Missed requirement
     - Open: bounded digit slots with a credit per slot, which brings per-exchange READYs back and needs the models again.
     - None: not built (K52).
   * - TP31
     - One exchange per digit overflows the 6-bit exchange index (81 exchanges at dnum = 54 on W32 full).
     - Data corruption
     - Stated limit of 64 exchanges; the ksw list must be of source tiles rather than digits (open).
     - None: not built (K52).
   * - TP32
     - modup, tqscale and moddown do not fit at N = 2^16 at any T as budgeted (18 to 28 limbs against 16), and one P tile cannot hold a BFV extended base of 22 P primes at c = 3.
     - Missed requirement
     - Open: several P tiles, partial sums per block of rows with credits, tqscale's second step as a per-tile extension.
     - None: not built (K52).
   * - TP33
     - The region checks on the largest shares reject the worked ksw example (26 limbs of scratch against 16).
     - Missed requirement
     - Open: partitioned scratch formulas per command, handles sized by the largest L_t.
     - None: not built (K52).
   * - TP34
     - The digit rule forces alpha = 1 at N = 2^16, and a digit across two shares has no check or status.
     - Missed requirement
     - Open: digits gathered at the receiver from several source tiles.
     - None: not built (K52).
   * - TP35
     - hoist and hrot never fit at N = 2^16 (the raised digits take l limbs on every Q tile).
     - Minor
     - Open: state the limit or stream the raised digits.
     - None: not built (K52).
   * - TP36
     - The partial fraction needs 64 bits, not 128, because the specification's estimate floors each term.
     - Minor
     - Open: 1 + n_b words in W64 and 2 + n_b in W32, the integer part the floor.
     - None: not built (K52).
   * - TP37
     - The exchange table of section Commands still lists the broadcasts that the capacity direction replaces.
     - Minor
     - Open: rewrite with the P tile's per-tile extensions.
     - None (plan text).
   * - TP38
     - The P tile's double-buffered ksw output is counted once (2 l' for 4 l').
     - Minor
     - Open: 4 l', or one region.
     - None: not built (K52).
   * - TP39
     - The plan gives 30 Q and 32 Q primes for the N = 2^16 set, and the latter needs 33 tiles.
     - Minor
     - The set is 30 Q and 4 P primes (the verification document's Table 1 rows); the link carries 64 tiles.
     - None (plan text).

Cases handled by the plan
=========================

The cases of the review of this release that the plan handles are listed in the following table. Each is a
top-level test in ``dv/tests/test_review.py`` (``make test-review-<build>-<test>``) that checks the records,
the stored images, RETIRED and IRQ_STATUS against the model, decrypts every key-switched result in the toy
RLWE, and checks every read address handshake on ``key`` against the read shares. Each passes on both layout
builds unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Test
   * - moddown of two polynomials, tqscale, modup and (W64) rescale on two sets back to back, so that each
       pass tag is reused while the pass that held it drains
     - every result equals the model
     - ``test_review_pass_tags``
   * - modup on set 1, a coefficient-domain ksw with g = 2, whose two digits fill both constant slots, and a
       second modup, so that extension, digit and inner-product passes of three contexts meet
     - both modups equal the model, the ksw decrypts
     - ``test_review_modes_across_contexts``
   * - l = 3, dnum 3, g = 1: the digit-table block of digit 2, which refills slot 0, returns SLVERR, with
       modups on set 1 ahead of the ksw and behind it
     - ksw MEM_ERROR, its destination POISONED, both modups OK
     - ``test_review_digit_error_refill``
   * - a double error armed in the first row of the tqscale source, read by the tqscale pass taken while the
       pass of a moddown on another set drains
     - tqscale ECC_ERROR, moddown OK
     - ``test_review_ecc_second_pass``
   * - a ksw whose first digit block returns SLVERR sends its whole program as skipped work behind a
       moddown of four Q and two P primes on another set
     - ksw MEM_ERROR, moddown OK
     - ``test_review_skips_behind_long_pass``
   * - reset once the conversion array is busy with four conversions on two sets, a register write in the
       first cycle after it, then the same commands again
     - every result equals the model
     - ``test_review_reset_two_passes``
   * - with the key record 200 cycles away, a store of the ksw's source, a load over its scratch rows under
       another handle, a store of its destination, a load over its source and a load of its scratch handle
     - the store of the source and the loads on other rows pass the set-up, the rest wait, all equal the
       model and the ksw decrypts
     - ``test_review_walker_meets_ksw``
   * - the same for auto k = 5, with a load over the permuted copy in its scratch
     - every result equals the model
     - ``test_review_walker_meets_auto``
   * - a resident scratch handle named by a store and an ntt right behind a ksw that runs, one that fails its
       record check and one that fails before traffic
     - INVALID (HANDLE) after the first two, OK after the third, as in ring order
     - ``test_review_scratch_handle_behind_ksw``
   * - ntt, intt and ntt of one handle and a product on set 1 passing a ksw in its set-up
     - every result equals the model, the ksw decrypts
     - ``test_review_transforms_pass_setup``
   * - SLVERR on the key record while a load, an ntt and an add on another set pass the set-up, then a store
       of the destination and a load of the scratch handle
     - ksw MEM_ERROR, store POISONED, the others OK
     - ``test_review_record_error_passing``
   * - a store passing a ksw in its set-up reads a double error
     - store ECC_ERROR, ksw OK and decrypts
     - ``test_review_ecc_store_passing``
   * - reset while the key record and a passing load are both on the bus, then the same commands
     - every result equals the model, the ksw decrypts
     - ``test_review_reset_in_setup``
   * - HALT while the key record and a passing load are both on the bus
     - IDLE only after both retire, with nothing outstanding; the rest runs once HALT clears
     - ``test_review_halt_in_setup``
   * - the streamed half 40 KiB below 2^32, so that the walk steps back below the boundary at every position,
       and the digit table one beat below 2^33
     - the ksw decrypts
     - ``test_review_key_across_4gib``
   * - load and store images that cross 2^32 inside a limb, and a conversion table one beat below 2^33
     - every result equals the model
     - ``test_review_images_across_4gib``
   * - the last limb-digit of one key stream returns SLVERR on its last beat while the next ksw's stream reads
       beside it
     - first ksw MEM_ERROR, second OK and decrypts
     - ``test_review_stream_abort_beside_next``
   * - a key stream, the table of a basis on another set and the record of a second ksw, with read data on
       about one cycle in three
     - no read taken against the shares; both ksw decrypt. On W32 layout the port held all 32 reads with the
       stream at 30, and the second record read was taken with 31 held (28 stream, 2 table); on W64 layout
       the reads peaked at 20
     - ``test_review_record_beside_stream``

Cases of the lane queues
========================

The cases of the review of the two lane queues that the specifications handle are listed in the following
table. Each is a top-level test in ``dv/tests/test_review_lanes.py``, written apart from this change, and
not on this branch. Each was run on W64 layout on a copy of this branch with that test file
(``make test-review-w64_layout-<test>``) and passed. W32 layout was run for ``test_lanes_walked_overlap``
only.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Test
   * - a walked transform and a program transform meeting on the transform engine
     - they alternate per limb, the engine completes in dispatch order and the lane events of each context
       stay in push order, so the program's waits on lane counts still cover its own work
     - ``test_lanes_walked_meets_program``, passed on W64 layout
   * - a walked ntt and add behind the ksw of ``test_sets_mid_ksw``
     - both end within their time alone, the change-over wait and one transform per limb and one more: the ntt
       982 cycles after its issue (977 alone) and the add 3,080 (1,393 alone) on W64 layout, and 1,002 and 3,769
       on W32 layout
     - ``test_lanes_walked_overlap``, passed on both layout builds
   * - a failed load, then an ntt, an intt passing the ntt, an add and a store of the poisoned handle, with an
       unrelated walked ntt beside them
     - the poison reaches the handle table when the load's context frees, the dependents issue after it, the
       skipped micro-operations are dispatched and counted as events, and the unrelated ntt runs
     - ``test_lanes_poisoned_walked``, passed on W64 layout
   * - HALT with work in both lane queues
     - issue stops, both queues drain, and IDLE follows only with no context in flight
     - ``test_lanes_halt_both_queues``, passed on W64 layout
   * - reset with work in both lane queues, an access in the first cycle after it, then the same commands
     - every result equals the model
     - ``test_lanes_reset_both_queues``, passed on W64 layout
   * - a fence behind work in both lane queues
     - the fence starts after every earlier retirement and the next command after the fence
     - ``test_lanes_fence_behind_both``, passed on W64 layout
   * - a walked command that reads the ksw's destination, and an in-place ntt of the ksw's source
     - both conflict with the ksw, which is no transform, and wait for it to free
     - ``test_lanes_true_dependence``, passed on W64 layout
   * - the walked lane queue filled by walked commands of 3 x 8 limbs while a program fills the lane queue
     - the walkers stall and both queues drain with no wait formed
     - ``test_lanes_both_queues_full``, passed on W64 layout
   * - completion events, per-context order, records in ring order with start cycles in issue order
     - as in in-order execution
     - ``test_lanes_order_and_events``, passed on W64 layout
   * - ntt, an in-place intt passing it and an in-place add on one handle
     - all walked, so they keep queue and engine order
     - ``test_lanes_same_handle_walked``, passed on W64 layout
   * - a walked ntt created over the ksw's scratch rows, an in-place intt of a modup's evaluation-domain result,
       and an in-place intt behind a ksw of an ntt issued before it
     - only ntt and intt pass, and both are walked
     - ``test_lanes_behind_program_rows``, passed on W64 layout
