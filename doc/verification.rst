======================
Verification
======================

.. sectnum::

Approach
========

The block has one transaction-level reference model (``dv/model/rp_model.py``), written from the interface
specification without reading the RTL. Expected values come from the model or from independent Python
big-integer arithmetic: a schoolbook negacyclic product for the transforms, big-integer residues for the lanes,
and a Python layout model for the DMA and the scratchpad. The model itself is checked without a simulator by
``make test-model``.

The scaling commands are modelled with Python big integers: each coefficient is reconstructed by CRT, and the
centered representatives and roundings of the specification's Commands table are computed directly. A second
path evaluates the specification's RNS formulas (fast basis extension with the v* estimate, the exact lift of
rescale and the first step of tqscale) from the words of the parameter-set and conversion tables. It is used
only by ``make test-model``, which checks that both paths agree outside the guard band on random and directed
inputs for every Table 1 set, that the RNS result inside the band is one the specification allows, that it
does move for inputs closest to one half, and that one wrong table word is caught. A rescale by d primes
repeats the single-prime step of the RNS path d times with the level going down, while the big-integer path
rounds x once by the product of the d primes. The model tests compare the two for d = 2, 3 and l - 1 on four
sets, at 0, Q_l - 1 and next to multiples of the dropped product and of its half.

The top-level tests drive ``rp_top`` through ``dv/tb/rp_tb_top.sv`` with cocotb and cocotbext-axi: an AXI4-Lite
manager on ``csr`` and two AXI4 memories on ``ct`` and ``key`` with configurable latency, backpressure and error
responses. The hardest units have their own testbenches. Every test has a cycle watchdog, runs on a fixed seed,
and runs with the concurrent assertions on. A failed assertion fails the test that was running when it fired
(section Known issues).

Verilator 5.052 gives ``$past`` and ``$stable`` of a signal declared inside a generate block the value of the
block's first iteration. A check over time on such a signal therefore compares registered copies, as the
scratchpad checks of ``rp_spad.sv`` and ``dv/unit/link/tb_link.sv`` do. In a small case a signal of the module
indexed by the genvar gave the right values.

Test plan
=========

The unit testbenches are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - What is checked
   * - rp_lane
     - ``test-lane``
     - every operation against big integers, primes of 20 to 60 bits (20 to 31 in W32), operands 0, 1, q - 1 and near q/2, latency, back-to-back set and prime changes
   * - rp_ew
     - ``test-ew``
     - add, sub, mul, mac, the fused step, copy and the scaled difference over whole limbs, aliasing, grant stalls, skip, uncorrectable reads, copy at one row per two cycles, lane-step constants looked up by the lane queue from a store stand-in, transforms back to back
   * - rp_ntt
     - ``test-ntt``, ``test-ntt-<case>``, ``test-ntt-full-<build>``
     - transforms against the specification's loops and a schoolbook product, INTT(NTT(x)) = x at every N, N changes, skip, errors, back-to-back transforms reading rows the previous ones write, a twiddle ring wrapped by each stream and filled during a scratchpad stall on every build
   * - rp_spad
     - ``test-spad``
     - layout conflict-freedom for every N and build, SECDED code, random traffic with a full scoreboard, arbitration and starvation bound, injection, reset under traffic
   * - rp_dma
     - ``test-dma``
     - limb round trips against the layout model, 4 KiB splitting, rate, read and write errors, uncorrectable store data, client channels, reset under traffic with the ports low in reset, 40 single-beat reads per read client against 1,500 cycles of latency (each burst tracker full), completion writes behind a held AWREADY (client AW FIFO full), skipped limb-digits behind slow key loads (key order FIFO full), 16 aborted key loads that complete behind skipped limb-digits while client reads hold every read of the key port (load completion FIFO full), page-crossing stores behind a held WREADY (W order FIFO at 34 of 40)
   * - rp_cmd
     - ``test-cmd``
     - expansion of every command, the programs of modup, moddown, rescale and tqscale in both domains for 1 to 3 polynomials with their cross-unit waits against unit models that complete after random delays, rescale by d = 1 (drop 0 and 1, equal to the single-prime program), 2, 3 and l - 1 primes with the rows, prime, constant row, lift level and waits of every pass up to the largest rescale of 12,285 lane micro-operations, the LEVEL, REGION and BUILD checks of the drop field, a basis on another set walked while a rescale of 15 primes runs, with the program resuming after it, one expander engine pushing per cycle and the program's last flag on exactly the last micro-operation of each conversion, every hazard kind including scratch rows, contexts, retirement, records, statuses, poison, errors of the csr, lane and basis conversion units, invalid reasons including OVERLAP, fetch error, halt and idle, transforms issued behind conflicting transforms and the poison of a failed writer, the auto, conversion, register and lane queues full behind a held unit, and the key and generator queues short of full behind a held stream with seven ksws queued, ksw and auto with decomposed keys (the program, its waits, stream fields and events, every check in order, read errors on a group block, a digit block and the key image, the widest stream and window fields, a hybrid ksw after them), and a hazard check of every key-switching program in its push order (rows, constant slots, window credits, waits on earlier pushes) that also finds each fault planted in copies of the expected programs, and on partitioned sets the own-limb walks, the checks on the largest shares, the partition sequence numbers across a fetch error, HALT_AT at issue, HALT_AT lowered and raised twice under independent loads fetched ahead and, set 2^31 - 1 ahead, changing no cycle of a run, and rescale exchange programs (d = 1 to 3, c = 1 to 3, both domains, as sender and receiver, one prime per tile) with the link events driven by the bench and a hazard check against those events that finds each planted removal of a first-pass receive wait
   * - rp_csr
     - ``test-csr``
     - registers, strobes, interrupts, counters, basis sequencing of the 8,192-word table (a bad header held to the end of the table, and MEM_ERROR ahead of it when a later beat fails), conversion table fetches (broadcast, context, read error, skip), the share fields of a partitioned table and each of its share checks failing alone (tile 0's first Q prime and first P prime among them), header against the specification and the RTL
   * - rp_scale
     - ``test-scale``
     - every conversion micro-operation on W64 layout, W32 layout and W64 full: pass fields, each constant of each request against the table layout, two-cycle answers, conversion slots per context, all sets resident, NOP and skip order, forwarded errors, lane-step lookups

The transform cases of ``dv/unit/ntt/test_ntt.py`` run one per simulation as ``make test-ntt-<case>`` on W64
layout, which the testbench selects by default, with the RAM macro models as ``make test-ntt-<case>-macros``
and under Verilator with coverage as ``make cov-test-ntt-<case>``. ``make test-ntt-full-w64`` and
``make test-ntt-full-w32`` run every case with the lane array on one full-size build in one simulation, and
``make test-ntt-full`` runs both. Their cycle watchdogs are twice those of the layout builds, and the
throughput case stops at N = 2^14 there (``make perf-ntt-0`` and ``make perf-ntt-1`` run it up to N = 2^16 with
the behavioural lanes). The two took 2,539 s (W64 full) and 1,968 s (W32 full) of wall time and 2,316 s and
1,750 s of CPU time, side by side at a load average of about 14, so both run in the extended set. ``make
test-ntt-w32_layout`` runs every case on W32 layout in one simulation (10 passed in 103 s), also in the extended set. The runs of each case are given in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - In CI
     - In ``make test-full`` only
   * - ``test_forward_exact``, ``test_table_bounds``, ``test_negacyclic_product``, ``test_reset_under_traffic``, ``test_ring_wrap_and_stall``
     - ``cov-test-ntt-<case>`` (W64 layout)
     - ``test-ntt-<case>`` and its ``-macros`` run (W64 layout), ``test-ntt-full-w64``, ``test-ntt-full-w32``
   * - ``test_limb_groups``
     - ``cov-test-ntt-test_limb_groups`` (W64 layout), ``cov-test-ntt-full-test_limb_groups`` (W64 full, behavioural lanes)
     - ``test-ntt-test_limb_groups`` and its ``-macros`` run (W64 layout), ``test-ntt-full-w64``, ``test-ntt-full-w32``
   * - ``test_mixed_stream``, ``test_skip_and_error``
     - ``test-ntt-<case>-macros`` (W64 layout)
     - ``test-ntt-<case>`` (W64 layout), ``test-ntt-full-w64``, ``test-ntt-full-w32``
   * - ``test_dependent_chains``
     - ``test-ntt-test_dependent_chains`` (W64 layout)
     - its ``-macros`` run (W64 layout), ``test-ntt-full-w64``, ``test-ntt-full-w32``
   * - ``test_throughput``
     -
     - ``test-ntt-test_throughput`` and its ``-macros`` run (W64 layout), ``test-ntt-full-w64``, ``test-ntt-full-w32``

The top-level tests are listed in the following table. Each runs on both layout-size configurations as
``make test-top-<build>-<test>``; the tests marked "full" also run on the full-size builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_registers``
     - reset values, ID, BUILD, GEOMETRY (also full size)
   * - ``test_basis_all_sets``
     - basis on all 8 sets, SET_VALID and SET_INFO
   * - ``test_basis_bad_header``
     - each refused header on a set that was resident: INVALID (SET), SET_VALID, SET_INFO and a load on the set
   * - ``test_basis_bad_header_read_error``
     - the same headers and a good one with SLVERR on the middle or last table beat: MEM_ERROR, the set not resident
   * - ``test_load_store_roundtrip``
     - load and store at every N that fits (also full size)
   * - ``test_arithmetic``
     - ntt, intt, add, sub, mul, mac against the model (also full size)
   * - ``test_tensor_with_selects``
     - a tensor product formed with polynomial selects
   * - ``test_n_changes``
     - N changing between adjacent commands
   * - ``test_ring_wrap``
     - CMD_SIZE = 4 with more than 16 commands
   * - ``test_ring_size_and_high_addresses``
     - ring sizes and 64-bit addresses
   * - ``test_handle_high_bits``
     - handle fields with bits 7:6 set
   * - ``test_fence``
     - fence ordering
   * - ``test_invalid_reasons``
     - every invalid reason and its poison
   * - ``test_keyed_checks``
     - the checks of ksw and auto before any traffic (HANDLE, AUTO_K, SHAPE, OVERLAP, poison) against the model
   * - ``test_poison``
     - poison per polynomial (design review R7)
   * - ``test_load_error_concurrent``
     - SLVERR in a load while a load of another handle completes
   * - ``test_store_error``
     - write-response error of a store
   * - ``test_interrupts``
     - threshold, error and drained sources
   * - ``test_memory_and_row_reuse``
     - store then load of one memory range, row reuse by a new handle (S1, S2)
   * - ``test_sets_64_cycles``
     - commands on different resident sets, 64-cycle rule
   * - ``test_fetch_error_resume``
     - descriptor read error, stop and resume (S4)
   * - ``test_reset_mid_traffic``
     - reset of block and memories in mid-traffic, access in the first cycle
   * - ``test_halt_drain_reset``
     - halt, wait for IDLE, reset, access in the first cycle (R5, S6)
   * - ``test_random_stream_seed1..3``
     - random command streams against the model, with backpressure and latency
   * - ``test_busy_slots``
     - busy butterfly slots of NTT then INTT over 8 limbs (also full size)
   * - ``test_dma_rate``
     - four loads and then four stores back to back at 200 and 500 cycles of latency, rate at the port and by PERF_DMA_CT_BUSY (also full size)
   * - ``test_dma_rate_offset``
     - the same at 500 cycles of latency with each image 64 m bytes past a 4 KiB boundary (m = 1, 5, 11, 15) (also full size, K46)
   * - ``test_ecc_inject``
     - single and double scratchpad errors through the registers
   * - ``test_one_limb_ntt_intt``
     - ntt then intt of one-limb handles back to back at every N, the intt starting before the ntt retires
   * - ``test_ntt_then_add``, ``test_add_then_ntt``
     - element-wise commands reading an ntt's result and ntts reading an element-wise result wait for it
   * - ``test_failed_ntt_poisons_intt``
     - an intt issued behind an ntt that fails on an uncorrectable word retires POISONED

The error streams of ``dv/tests/test_errors.py`` run as ``make test-err-<build>-<test>`` on both layout-size
configurations, one target per seed (``test_errors_seed1``, ``test_errors_seed2_backpressure``,
``test_errors_seed3_latency`` and ``test_errors_seed4_decerr``, and the keyed seeds ``test_errors_seed5_keyed``,
``test_errors_seed6_keyed_backpressure`` and ``test_errors_seed7_keyed_latency``, and the hoisted seeds
``test_errors_seed8_hoisted`` and ``test_errors_seed9_hoisted_backpressure``). Each seed draws every invalid
reason that its build can raise at least four times. A failing command is often followed by commands that read the poisoned
handle, so poison travels through chains of transforms, sums, products, a mac and a final store. Single-beat
SLVERR and DECERR responses are placed in load and store bursts, parameter-set table reads, descriptor fetches
and completion-record writes while commands on other handles run. A descriptor error stops the ring in the middle
of a batch and is answered with RESUME, with and without HALT. Each seed halts the engine with commands queued,
checks that nothing moves, and releases it. Later it resets the block with every memory kept, after HALT and IDLE
in three seeds and in mid-traffic in ``test_errors_seed3_latency``. At random quiescent points the records, the
stored images, the targets of failed stores (which must stay untouched), STATUS, RETIRED, SET_VALID, SET_INFO,
IRQ_STATUS and ``irq_o`` are compared against the model, and some IRQ_STATUS bits are cleared. A seed fails if
fewer than 20% of its commands retire INVALID, 12% POISONED or 6% MEM_ERROR, if any reachable reason is drawn
fewer than three times, if it meets fewer than two memory errors of any kind (three for loads), or if any
interrupt source is seen set at fewer than two checkpoints. The first four seeds draw as they did before ksw and
auto were built, so their ksw and auto commands are mostly invalid ones; the model now runs both as specified in
every seed. They add valid ksw and auto commands on the smallest ring dimension, with their scratch and
destination placed apart from the live handles, failures with DNUM (descriptor dnum or a malformed record),
WINDOW (g of 0 or above the largest group, w of 0, and w < min(g, d)), LEVEL (a key of level 1) and AUTO_K, and
single-beat read errors in the record, a digit block or a streamed limb of a copy of a key. A keyed seed also
fails if fewer than four ksw or auto commands retire OK or fewer than three retire MEM_ERROR.
The hoisted seeds are keyed seeds that also draw hoist and hrot units: a hoist and one to three hrot on its
raised handle, each with its own destination and one shared scratch region, with single-beat read errors in the
hoist's record or digit blocks or in one hrot's record or streamed half, and failing rotations (AUTO_K, DNUM,
WINDOW, hrot into r) or commands that name r (store, ntt), each followed by an hrot. A hoisted seed also fails if
fewer than three hoist and five hrot retire OK or if no hoist and no hrot retires MEM_ERROR. Seeds 1 to 7 draw
as before. BUILD is raised only in the W32 build. HANDLE, SHAPE, LEVEL, T, ALIGN, REGION and OVERLAP are
drawn partly from modup, moddown, rescale and tqscale, always on handles whose parameter set is resident,
because the specification leaves a scaling command on a handle of a set that is not resident open.

The queue tests of ``dv/tests/test_queues.py`` run as ``make test-queue-<build>-<test>`` on both layout-size
configurations. They hold the ready or data signals of the memory models and of the register port for thousands
of cycles with work queued behind them, so that the command queues, the DMA FIFOs and the key-window credits
reach their limits, and every result is then checked against the model. The cases are given in the following
table.

.. list-table::
   :header-rows: 1

   * - Test
     - What is checked
   * - ``test_write_stall``
     - eight stores of one 16-limb handle with AW and W of ``ct`` held, then W alone, then the records of short commands with AW held
   * - ``test_read_stall``
     - a 16-limb load and seven stores behind it with the read data of ``ct`` withheld, then with ARREADY held, then the load behind a store with W held
   * - ``test_short_command_burst``
     - four transforms of one handle of two 16-limb polynomials in flight, then 40 adds, subs and fences in the evaluation domain written at once
   * - ``test_csr_backpressure``
     - four reads and four writes of the register port with RREADY and BREADY held low for 200 cycles
   * - ``test_ksw_ecc_before_stream``
     - a double-bit error armed before a ksw is queued retires the ksw ECC_ERROR
   * - ``test_ksw_digit_table_error``
     - a read error over the digit-constant table of the key retires the ksw MEM_ERROR
   * - ``test_ksw_key_stalls``
     - a ksw with w = 1 while the key port withholds its read data for 400 of every 700 cycles, against the toy-RLWE decryption

The design review cases of ``dv/tests/test_review.py`` run as ``make test-review-<build>-<test>`` on both
layout-size configurations. Each works one case of the review of this release through the top level (pass tags
reused while answers are in flight, a constant slot refilled under a running digit, record reads while the
key port's shares are held, the walker and the expander on one handle, resets and errors in the middle of each
change, reads across 4 GiB) and checks the records, stored images and registers against the model, decrypts
every key-switched result, and checks every read handshake on ``key`` against the read shares of the
specification. ``test_review_no_digit_read_after_error`` checks that no digit-table block is fetched from memory
after a ksw has failed (design review KS6). The cases that pass run in CI on W64 layout; the known failure
(design review RV1 on W64 layout) runs in the extended set.

The cases of ``dv/tests/test_review_lanes.py`` put limb-wise commands on set 1 beside a ksw on set 0 at
N = 2^10 and run as ``make test-review-<build>-<test>`` (``make test-review-lanes-<build>`` runs them all). Each
checks the records, statuses, stored images and registers against the model, checks that start and retire
cycles of the records never go back, and decrypts the key-switched result in the toy RLWE. A walked command is
timed from its issue to the issue of the store that reads its result, both from the completion records. The
cases are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_lanes_walked_overlap``
     - an ntt and an add of one limb written 1,000 cycles after the ksw of ``test_sets_mid_ksw``; each must end
       within its time alone plus two one-limb transforms plus 64 cycles, the add also 2,048 cycles more
   * - ``test_lanes_handover_runs``
     - the ksw (l = 2, w = 3) alone, an add of up to 8 limbs alone, then three such adds written during the ksw;
       the ksw must end within alone plus, per add, its time and two one-limb transforms, plus 64 cycles
   * - ``test_lanes_behind_conversion_after_ksw``
     - a modup on set 2 and an ntt of one limb written 1,000 cycles after the ksw of ``test_sets_mid_ksw``, with
       the bound of ``test_lanes_walked_overlap`` on the ntt
   * - ``test_lanes_engine_backlog``
     - an ntt of one limb written 200 cycles after an evaluation-domain modup of up to 10 Q limbs (W64 layout),
       whose program starts with one INTT per limb, with the bound of ``test_lanes_walked_overlap``
   * - ``test_lanes_walked_meets_program``
     - walked ntt, mul and intt on set 1 and an ntt on set 0 beside a coefficient-domain ksw, and walked intt
       and add beside an evaluation-domain ksw
   * - ``test_lanes_poisoned_walked``
     - a load that returns SLVERR behind the ksw, then ntt, intt in place, add and store of the poisoned handle
       and an unrelated ntt; statuses against the model
   * - ``test_lanes_halt_both_queues``
     - HALT 300 cycles after walked work of three limbs per handle is written behind the ksw; IDLE with no
       context in flight and nothing outstanding, no movement while halted, then the rest
   * - ``test_lanes_reset_both_queues``
     - reset at the same point, a register write in the first cycle after it, then the same commands again
   * - ``test_lanes_fence_behind_both``
     - a fence behind the ksw and walked work; it issues after every earlier retirement, later commands after it
   * - ``test_lanes_true_dependence``
     - a store, an in-place ntt and an add of the ksw's destination and an in-place ntt of its source behind it
   * - ``test_lanes_both_queues_full``
     - pairs of ntt and a passing intt on handles of three polynomials, as many as the rows beside a ksw allow;
       on W64 layout that is 18 walked lane micro-operations against a walked queue of 64, so neither lane queue
       fills there, and on W32 layout 72
   * - ``test_lanes_order_and_events``
     - dependent walked commands, an INVALID add and a load behind the ksw, records in ring order
   * - ``test_lanes_same_handle_walked``
     - ntt, a passing intt, ntt, add, mac and intt of one handle behind the ksw
   * - ``test_lanes_behind_program_rows``
     - an intt behind the ksw that passes an ntt issued before it, an ntt created over the ksw's scratch rows,
       and an in-place intt of an evaluation-domain modup's result

The cases that pass on W64 layout run in CI, and ``test_lanes_engine_backlog`` (K39) runs in the extended set as
a known failure, as does ``test_lanes_walked_overlap`` on W32 layout. ``test_lanes_walked_overlap`` and ``test_lanes_behind_conversion_after_ksw`` pass only with the
walked lane queue: with one lane queue the ntt ended 20,122 and 29,385 cycles after its issue on W64 layout,
and with two it ends 982 cycles after its issue in both (alone 977,
``make test-review-w64_layout-test_lanes_walked_overlap``, ``-test_lanes_behind_conversion_after_ksw``).

The full-size measurements of ``dv/tests/test_perf.py`` run ntt then intt at N = 2^16 on W64 full
(``make perf-ntt16-w64``, which fails if the butterfly count differs from N/2 log2 N per limb and reports the
cycles per limb) and the ksw shapes of design review KS1 and KS2 against the target (``make perf-ksw-shapes``).

The automorphism tests of ``dv/tests/test_auto.py`` run as ``make test-auto-<build>-<test>`` on both
layout-size configurations, and ``make test-auto-<build>`` runs them all. The model follows the specification
of auto in these tests. Every destination is stored and compared with the model bit for bit. The model applies
X to X^k to the coefficient-domain limbs and hands them to the key-switching core, and
``dv/model/test_auto_model.py`` shows this equal to the permutation of evaluation-domain positions of the
specification, under the specification's transform and by direct evaluation at the odd powers of psi. The tests
are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_auto_exponents``
     - k = 1, 3, 5, 25, 125, 5^(log N - 2), 5^(log N), 2N - 1 and a random odd k at every N from 2^10 to the largest N of the build where source, destination and scratch fit (every N on W32 layout, not 2^12 on W64 layout)
   * - ``test_auto_n_changes``
     - auto commands alternating between sets of N = 2^10 and 2^11
   * - ``test_auto_decrypts``
     - a toy RLWE ciphertext under s, the key from s(X^k) to s, decryption of the result under s within the noise bound of m(X^k), in both domains
   * - ``test_auto_coefficient_domain``
     - coefficient-domain sources of 1, 2 and 3 polynomials where they fit, k = 3 and 2047
   * - ``test_auto_k_invalid``
     - even k and k >= 2N retire INVALID (AUTO_K) with no data traffic on either port, and the destination is poisoned
   * - ``test_auto_key_stream_error``
     - SLVERR in the middle of the streamed key half, an ntt and intt alongside that retire OK, the destination poisoned and the scratch handle dropped
   * - ``test_auto_reset_mid_permutation``
     - a reset once PERF_AUTO_BUSY has moved and well before the permutation step can end, a write to CMD_BASE_LO in the first cycle after reset, then the source loaded again and an auto and store against the model
   * - ``test_auto_full_n16``
     - two autos at N = 2^16 on the full-size builds (``make test-auto-w64-test_auto_full_n16``, outside CI)

Every test above passes on both layout builds. CI runs the exponent sweep at N = 2^10 only
(``make test-auto-<build>-exponents-10``), because the whole sweep takes about half an hour per build; the
other ring dimensions run in ``make test-full``. ``test_auto_full_n16`` was not run for this release.

The hoisted-rotation tests of ``dv/tests/test_hoist.py`` run as ``make test-hoist-<build>-<test>``, and
``make test-hoist-<build>`` runs them all. Each compares the records, the stored images and RETIRED with the
model bit for bit and decrypts every rotated result in the toy RLWE within the noise bound of m(X^k). A case
that needs more than the 32 limbs that W64 layout holds at N = 2^10 runs on W32 layout alone, and the cases at
N = 2^16 and at the target shape run on the full-size builds. The same cases run on the model alone in
``dv/model/test_hoist_model.py`` (``make test-model``), which checks their regions, statuses and decryption
without a simulator. The tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
     - Builds
   * - ``test_hoist_c<c>_coef``, ``test_hoist_c<c>_eval``
     - c = 1, 2 and 3 in each domain: one hoist, hrot with k = 5, 25, 2N - 1 and 1, then auto with the key of k = 5, which must equal that hrot outside the guard band
     - both layout builds
   * - ``test_hoist_every_level_dnum1``, ``_dnum_l``, ``_dnum2``
     - levels from L down to 1 with dnum = 1, dnum = L and a dnum that does not divide L
     - both layout builds
   * - ``test_hoist_groups``
     - g = 1 and g = d, and g = 2 for d = 3, each at w = min(g, d) (H2); d = 3 on W32 layout, d = 2 with c = 1 on W64 layout
     - both layout builds
   * - ``test_hoist_digits_above_group``
     - d = 5 above the largest group of 4, with g = 1 (H3)
     - W32 layout
   * - ``test_hoist_checks``
     - the reasons of hrot before and after the record read, dst and scratch over every part of r (H1), r named by ntt, intt, add, store and ksw (SHAPE), hrot into r (OVERLAP, then POISONED), a load at r's number (H6)
     - both layout builds
   * - ``test_hoist_check_shapes``
     - the reasons that need other sources and keys: HANDLE, ALIGN, REGION, OVERLAP, DNUM and LEVEL of hoist, a source with P or on a set without P, r at another level or of another set, a key below the level of r, w < min(g, d), and a coefficient-domain hoist whose scratch fields name its source
     - both layout builds
   * - ``test_hoist_region``
     - a region of r past the last row and one whose 16-bit row sum wraps at N = 2^12 (H4), and d = 1 below dnum 3
     - both layout builds
   * - ``test_hoist_n16_region``
     - regions of r at N = 2^16 that pass 65,536 rows, one ending exactly 2^16 rows above its base (H4)
     - full-size builds
   * - ``test_hoist_n_change``
     - N changing between a hoist or hrot and the next command, on sets of N = 2^10 and 2^11
     - both layout builds
   * - ``test_hoist_in_flight``, ``test_hoist_rows_in_flight``
     - four hrot on one r with their own keys, destinations and scratch, all issued before the first retires, then a load at r's number or a load of another handle into r's rows, which must start after them
     - W32 layout
   * - ``test_hoist_key_error``
     - SLVERR in the streamed half of one of the four hrot: that one MEM_ERROR and its destination poisoned, the other three decrypt
     - W32 layout
   * - ``test_hoist_failed``
     - a hoist whose record or digit-block read fails (every hrot on r POISONED), then a hoist that succeeds; a poisoned source
     - both layout builds
   * - ``test_hoist_ecc_raised``
     - a double error placed in r after the hoist: every hrot reading it ECC_ERROR, a hoist again, then OK (H5)
     - both layout builds
   * - ``test_hoist_ecc_source``
     - a double error written into the source by its load: the hoist ECC_ERROR with r poisoned, the hrot on r POISONED, then OK after the source is loaded again
     - both layout builds
   * - ``test_hoist_reset_mid_hrot``
     - reset once the hoist has retired and its hrot streams its key, the hrot and hoist again as the first commands after reset (CMD_PROD written in the first cycle, both INVALID with HANDLE), then the sequence to completion
     - both layout builds
   * - ``test_hoist_halt``
     - HALT while the hoist runs and again while the first of two hrot streams, each time IDLE with no transfer outstanding, then the rest
     - both layout builds
   * - ``test_hoist_target``
     - the target shape (``make perf-hoist-w64``)
     - full-size builds

Every test above passed on both layout builds where it runs (``make test-hoist-w64_layout``,
``make test-hoist-w32_layout``), and ``test_hoist_n16_region`` passed on W64 full and W32 full, on the merge of the
decode stage and the programs of the two commands. In ``test_hoist_in_flight`` the four hrot started within 21
cycles of each other and retired about 4,000 cycles apart, and the load behind them started one cycle before
the last one retired. In ``test_hoist_ecc_raised`` the first trial, with the error armed at 0.97 of the hoist's
time alone, placed the word in r on both layout builds. The hoisted seeds of the error streams passed on both
layout builds. CI runs 16 of the cases (``HOIST_CI`` in ``dv/tests_hoist.mk``): eight on W64 layout on the
simulator and eight on W32 layout under coverage from the shared coverage model (``make
cov-test-hoist-w32_layout-<test>``), ``test_hoist_ecc_source`` among them for the cover point of a hoist that
retires ECC_ERROR. ``make test-full`` runs the rest. On W64 full the target run
(``make test-hoist-w64-test_hoist_target``, which ``make perf-hoist-w64`` runs) took 63,512 cycles from the
hoist's start to the last retirement against 75,878 and 14,752 cycles for one hrot alone against 15,974, and
four auto of the same shape took 77,188 cycles. On W32 full, where the figures have no target, the same
run took 34,281, 8,160 and 43,023 cycles (``make test-hoist-w32-test_hoist_target``), and every rotation of
both runs decrypted.

The tests of decomposed keys in ``dv/tests/test_klss.py`` run as ``make test-klss-<build>-<test>``, and
``make test-klss-<build>`` runs them all. Each builds a decomposed key from a hybrid toy-RLWE key in
``dv/model/rp_klss.py`` (pieces of each key group, the image and both tables), takes r' from the bound on T,
compares the statuses, details, stored images, RETIRED and IRQ_STATUS with the model, and decrypts every
key-switched result. The model computes a decomposed ksw from its sums over T with the exact conversion, refuses a
case where T is too small, and checks that result against hybrid key switching with the logical key. The same
cases run on the model alone in ``dv/model/test_klss_model.py`` (``make test-model``). W64 layout holds 32 limbs
at N = 2^10, so the cases that need more run on W32 layout (design review KD6). The tests are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
     - Builds
   * - ``test_klss_c<c>_coef``, ``test_klss_c<c>_eval``
     - ksw with a decomposed key, c = 1, 2 and 3 in each domain
     - both layout builds
   * - ``test_klss_unaligned_pointers``
     - a record whose image, digit-table and group-table addresses have bits [5:0] set and whose seed words are not 0 (KD8)
     - both layout builds
   * - ``test_klss_auto_c1_coef``, ``test_klss_auto_c2_eval``, ``test_klss_auto_c3_coef``
     - auto with a decomposed key, k = 5 and 2N - 1; c = 3 with l = 3 and dnum = 2 on W32 layout (KD6)
     - both layout builds, the last W32 layout
   * - ``test_klss_every_level_dnum1``, ``_dnum_l``, ``_dnum2``
     - levels from L down to 1 with dnum = 1, dnum = L and a cut digit at d = 2 with beta = 3 (KD6)
     - both layout builds, the last W32 layout
   * - ``test_klss_window``
     - g = d + 1 and w = 2 d + 1
     - both layout builds
   * - ``test_klss_groups``
     - d = 1 with four and six key groups, so the constant slots and the AT buffers are reused (KD2)
     - both layout builds
   * - ``test_klss_busy_lanes``
     - an evaluation-domain ksw behind six transforms on another set, and on W32 layout auto in both domains (KD1)
     - both layout builds
   * - ``test_klss_checks``
     - every decode and record check of a decomposed key in its order, and the poison of dst after a failed record check (KD3)
     - both layout builds
   * - ``test_klss_hoist_records``
     - hoist and hrot with decomposed records and records with one of beta and r' at 0 (KD7)
     - both layout builds
   * - ``test_klss_read_errors``
     - SLVERR on the record, a digit block, a group block and the key image: MEM_ERROR, dst poisoned, later commands run
     - both layout builds
   * - ``test_klss_ecc_source``
     - a double error in the source: ECC_ERROR with dst poisoned
     - both layout builds
   * - ``test_klss_reset_mid``
     - a reset while a decomposed ksw streams its key, and a CMD_PROD write in the first cycle after it
     - both layout builds
   * - ``test_klss_store_fence``
     - a store over the group-constant table, a fence and a ksw that reads the new table (KD5)
     - both layout builds
   * - ``test_klss_beside_sets``
     - a decomposed ksw beside a hybrid ksw on another set and a load and an ntt on a third, each starting within 64 cycles
     - W32 layout
   * - ``test_klss_n_change``
     - a decomposed ksw at N = 2^10 followed by a hybrid ksw at N = 2^11
     - W32 layout
   * - ``test_klss_record_wide``
     - K' = 126 runs and K' = 128 retires DNUM (KD4)
     - full-size builds
   * - ``test_klss_target``
     - the ksw target shape (N = 2^12, 6 Q and 2 P primes, dnum 3, g = 3, c = 2, evaluation domain, 200 cycles of
       latency) with a decomposed key of beta = 2 and the smallest r' of the T condition at w = 3 and 6, then the
       hybrid key at w = 6, each timed from start to retirement; the hybrid run fails on W64 full above 19,968 cycles
     - full-size builds

Every test above passed on both layout builds where it runs (``make test-klss-w64_layout``,
``make test-klss-w32_layout``). On W64 full ``test_klss_record_wide`` and ``test_klss_target``
(``make perf-klss-w64``) passed on the RTL of 1e5b465. Neither was run on W32 full. With 60-bit T primes the
target run takes r' = 3 (T of 178 bits against a bound of 175 bits), and the figures are in the results. CI runs
four of the cases (``KLSS_CI`` in ``dv/tests_klss.mk``) on the simulator, ``test_klss_checks``, ``test_klss_c2_eval``
and ``test_klss_read_errors`` on W64 layout and ``test_klss_c3_coef`` on W32 layout, and ``make test-full`` runs the
rest. The waits of design review KD1 and KD2 are checked in CI by the hazard checker of ``make test-cmd`` for
every shape of its cases.

The tests of basis conversion and scaling in ``dv/tests/test_scale.py`` run as
``make test-scale-<build>-<test>`` on both layout-size configurations, and ``make test-scale-<build>`` runs
them all. Each command's destination is stored and compared with the model's big-integer result, coefficient
by coefficient in the coefficient domain (an evaluation-domain image is first inverse-transformed). Outside the
guard band every coefficient must be exact. Inside it the result may differ by exactly the off-by-one that the
specification allows, and the count of such coefficients is logged. A failure prints the command sequence, the
expected and the observed residues of the first wrong coefficients, and the directed input that produced them.
The tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_modup_sweep``, ``test_moddown_sweep``, ``test_rescale_sweep``, ``test_tqscale_sweep``
     - each command in both domains with 1, 2 and 3 polynomials, random inputs with directed ones in the first polynomial (0, Q - 1, Q/2 from both sides, every residue at q - 1 and q/2, fractions 2^-40 + 2^-50 and 2^-39 from one half, one half plus and minus 2^-60, and the closest values the moduli allow); rescale retires INVALID (BUILD) on W32
   * - ``test_scale_guard_band``
     - the directed inputs on six to eight Q primes, with the count inside the guard band reported and at least three required
   * - ``test_scale_smallest_eval``
     - rescale at level 2 and moddown at level 1, one polynomial each, evaluation domain, at the largest N of the build, so the lane step directly follows the transform of its operand (rescale retires INVALID (BUILD) on W32)
   * - ``test_modup_two_tables``
     - two modups back to back on different contexts, each with its own conversion table (same set at levels 2 and 1, then two sets), in both domains, with their start and retire cycles logged
   * - ``test_basis_between_conversions``
     - a basis of a third set queued between modups on two other sets, in both domains, exact results and the start and retire cycles of all three logged
   * - ``test_scale_checks``
     - HANDLE, BUILD, SHAPE (also moddown and tqscale on a P-flagged handle of a set without P primes, whose load is legal and holds the Q limbs only), LEVEL (rescale at level 1, tqscale below the full level), T, ALIGN, REGION of the destination and of the scratch region, OVERLAP of destination, scratch region and scratch handle, an ignored scratch field, the poison of a resident destination
   * - ``test_overlap_elementwise``
     - OVERLAP of add, sub, mul and mac for each operand and of ntt and intt into a separate destination, exact in-place operations still legal
   * - ``test_scale_n_changes``
     - the four commands alternating between sets of N = 2^10 and 2^11
   * - ``test_scale_sets_64_cycles``
     - modup on two resident sets back to back, retire(B) - retire(A) - d(B) at most 64 cycles, and a modup beside an ntt on another set, start gap at most 64 cycles
   * - ``test_modup_table_error``
     - SLVERR in the conversion table, an ntt alongside that retires OK, readers of the destination retire POISONED
   * - ``test_moddown_load_error``
     - SLVERR in the middle of the load that feeds a moddown, a load and an ntt alongside, readers POISONED
   * - ``test_moddown_ecc_error``
     - a double error armed by ECC_INJECT and written by an evaluation-domain moddown, a store alongside that retires OK, readers POISONED
   * - ``test_perf_bconv_busy``
     - PERF_BCONV_BUSY is 0 after a clear, counts during a modup, at most its start-to-retire time, and holds while idle
   * - ``test_rescale_composite_sweep``
     - rescale with d = 2 at level 3, d = 3 at level 4 and d = l - 1 = 4 at level 5 on a set of five Q primes, in both domains with 1, 2 and 3 polynomials, random inputs with directed ones in the first polynomial (0, Q_l - 1, values next to multiples of the dropped product, next to its half and next to the top multiple of Q_l), each result also checked against one rounding of the source integers by the product; drop 0 and drop 1 store the same image as a descriptor without the field; INVALID (BUILD) on W32
   * - ``test_rescale_composite_checks``
     - HANDLE ahead of LEVEL, LEVEL at d = l and d = 255, d = l - 1 accepted, REGION with the scratch region ending at the last row (accepted) and one limb past it in both domains and of the destination, OVERLAP of the scratch region with src and with dst at the span of d where the span of d = 1 does not overlap, OVERLAP of the scratch handle with src and dst, the poison of a resident destination; every record is compared with a list of expected statuses and details as well as with the model; on W32 every command with a resident source retires INVALID (BUILD)
   * - ``test_rescale_composite_basis_64``
     - the composite rescale with the most lane micro-operations that fits at N = 2^10, in the evaluation domain with d = l - 1, then a basis of another set; because the basis retires behind the rescale, its end is taken at the key port as the last beat of its table read, and it must come at most 64 cycles later after the rescale's start than the end of the same basis run alone after its issue; start(basis) - start(rescale) at most 64 cycles
   * - ``test_rescale_composite_n_changes``
     - composite rescales on sets of N = 2^10 and N = 2^11 back to back in both domains, and a rescale by one prime of the result of a rescale by two primes at its new level, whose result must equal one rounding of the source by all three primes
   * - ``test_rescale_composite_ecc``
     - a double error armed by ECC_INJECT while an evaluation-domain rescale with d = 3 is the only command in flight, right after its submission and at 0.3, 0.6, 0.9, 0.97 and 0.99 of its time alone; the word that holds the error is found through the scratchpad backdoor of the testbench and must lie in the destination or scratch region; the rescale retires ECC_ERROR exactly when ECC_UNCORR counts, its destination is then poisoned, a store of the destination retires ECC_ERROR when an OK rescale left the word in it, the scratch handle is not resident, and a rescale after the trials retires OK with exact results

The model and every test follow the specification with every command built. ``test_modup_sweep`` also covers modup in the evaluation domain with three polynomials.
Conversion tables are placed only in the memory behind ``key``, which the engine reads with ID 2. The
testbench keeps separate memories behind ``ct`` and ``key``, so no store can overwrite a table that a later
command reads, and no pair of a store and a table read needs a fence. A scaling command on a handle whose set
is not resident is left open by the specification, so the model stops the test with ``UndefinedCase`` there,
and no test or stream produces it.

On W64 layout the scratchpad holds 32 limbs at N = 2^10, so three shapes of ``test_rescale_composite_sweep``
are not run and are logged as such: d = 3 at level 4 with three polynomials in the evaluation domain (33
limbs) and d = 4 at level 5 with three polynomials in both domains (39 and 42 limbs). For the same reason no
composite rescale of that build pushes more lane micro-operations than the lane queue holds. The largest, one
polynomial at level 11 with d = 10 in the evaluation domain, pushes 120 by the program steps of
``doc/microarchitecture.rst`` against a lane queue of 128, and ``test_rescale_composite_basis_64`` runs that
shape. The start cycles of the records do not show a basis held behind the program, because the basis issues
at once and only its work waits, so the case measures the end of the basis's table read at the key port.

Integer basis extension and scaling
-----------------------------------

The int forms of modup and tqscale are modelled in ``dv/model/rp_behz.py``. ``behz_modup`` and
``behz_tqscale`` compute the results of the specification in big integers for one coefficient, and the model
stores their residues, so the expected images are exact and have no guard band. ``behz_modup_check`` and
``behz_tqscale_check`` read only the residues of the source and of the result. They rebuild x, c' and X by
CRT and check the bounds of the specification: c' is congruent to x modulo Q_l, \|c'\| < Q_l (1/2 + l / 2^e)
and c' - x_c is -Q_l, 0 or Q_l, and the tqscale int result lies in [round(t X / Q) - L, round(t X / Q)]
modulo Q wherever \|E\| < B (m_sk / 2 - k_a + 1). A check that cannot apply (an auxiliary base too small to hold
c', or an X outside the bound) says so, and the tests choose their inputs inside it. A second path,
``behz_modup_table`` and ``behz_tqscale_table``, follows the words of the int tables of ``rp_tables.ParamSet``
as the conversion passes read them, which checks the table generators against the formulas.

The model cases are in ``dv/model/test_behz_model.py`` and run with the other model tests in
``make test-model``. They are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_modup_formula_against_bounds``
     - (l, k_a) = (1, 2), (2, 3) and (6, 7), e = 16 and 32, W64 and W32 primes, coefficients 0, 1, -1, plus and minus Q_l / 2, every residue at q - 1 and (q - 1) / 2, just above -Q_l / 2, and 40 random ones; formula, bounds and table path agree
   * - ``test_tqscale_formula_against_bounds``
     - the same shapes, X at 0, 1, -1, plus and minus Q / 2, t X / Q near one half, at plus and minus the bound and 40 random values inside it; the result is E and lies in its range
   * - ``test_modup_offsets_reach_both_sides``, ``test_uncentred_r_breaks_the_modup_bound``
     - c' takes x_c and x_c + Q_l near -Q_l / 2, and r taken in [0, 2^e) breaks the bound, so the check can fail
   * - ``test_checks_catch_wrong_results``, ``test_tqscale_check_outside_the_bound``
     - both checks reject a wrong residue, c' two multiples of Q_l away and a tqscale result one above or L + 1 below round(t X / Q)
   * - ``test_table_with_auxiliary_base``, ``test_integer_table_sizes``
     - header bits [31:24], every per-prime word of the A primes at index Q + k + j, the word counts of both int tables and the second part at byte 16,384
   * - ``test_assembler_int_fields``
     - ``aux``, ``int`` and ``e=`` in the descriptor bits, and disassembly that assembles back to the same bytes
   * - ``test_model_modup_int``, ``test_model_tqscale_int``
     - both commands through the model on W64 and W32 layout, both domains, against the formulas and the bounds
   * - ``test_model_a_handles_like_the_others``, ``test_model_checks``, ``test_model_basis_auxiliary_counts``, ``test_model_int_errors_and_poison``
     - load, store, ntt, intt, add, mul and mac of A handles, every check of the int forms in its order, the extension checks of the other commands, the basis refusals and SET_INFO, table read errors in both parts and poison

The top-level cases are in ``dv/tests/test_behz.py``. They run as ``make test-behz-<build>-<test>`` on both
layout-size configurations, and ``make test-behz-<build>`` runs them all. Each case loads its source, runs the
command and stores the destination. The records and the stored image are compared with the model bit for bit,
and the stored residues are then checked against the formulas and the bounds above. A failure prints the
command sequence and the first wrong coefficients with their inputs. The sets are at N = 2^10 with Q primes two
bits below the largest of the word and P and A primes at the largest. The set with k_a = 2 has two Q primes and
one P prime, and the set with the largest k_a has three Q primes, no P prime and 13 A primes, 16 primes in all.
The cases are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_behz_modup_ka2``, ``test_behz_modup_ka_max``
     - modup int at l = 1 and l = L, e = 16 and 32, both domains, 1 to 3 polynomials, directed inputs as in the model cases in the first polynomial
   * - ``test_behz_tqscale_ka2``, ``test_behz_tqscale_ka_max``
     - tqscale int in both domains with 1 to 3 polynomials, X inside the bound with the directed values in the first polynomial
   * - ``test_behz_chain_n_change``
     - modup int on sets of N = 2^10 and 2^11, then tqscale int of each result, all in the ring at once, so N changes between adjacent commands
   * - ``test_behz_a_handles``
     - load and store of A handles with the image read back unchanged, in-place ntt, mul, intt and add on both sets
   * - ``test_behz_basis``
     - basis with k_a = 1 and with Q + k + k_a = 17 retires INVALID (SET), 16 primes are taken, SET_VALID and SET_INFO with k_a
   * - ``test_behz_invalid``
     - 60 refusals, each record checked: every check of both int forms in order (HANDLE, SHAPE without an auxiliary base and for the wrong extension, EXP at e = 0, 15, 33 and 255 and ahead of ALIGN, T, LEVEL, ALIGN, REGION of destination and scratch, OVERLAP), the int flag on every other opcode (OPCODE), loads of ext 3 and of A on a set without one, operands of different extensions, A handles as the source of modup, moddown, tqscale, rescale, ksw, auto, hoist and hrot (SHAPE, BUILD for rescale on W32), and resident destinations of another extension, which are poisoned and whose stores retire POISONED
   * - ``test_behz_cover_shapes``
     - an HPS modup and a modup int at e = 24 next to each other in both domains, tqscale int in both domains, sub of A handles, mul and mac of P handles, and both int forms of a source whose load failed (POISONED); CI runs it on both layout builds, so that the W32 points of the int forms are hit

Shapes that do not fit the scratchpad are logged with their limb count and not run. On W64 layout (32 limbs
at N = 2^10) tqscale int with the largest k_a runs one polynomial in the coefficient domain only, because the
evaluation-domain form needs 48 limbs, and modup int with the largest k_a runs one polynomial. W32 layout (64
limbs) runs the evaluation domain and two polynomials of these as well. CI runs every layout case on W64
layout, and ``make test-full`` runs them on W32 layout.

The model cases pass (``make test-model``, 310 tests with the rest of the model). Every case of
``test_behz.py``, ``test_behz_bfv.py`` and ``test_behz_errors.py`` passed on both layout builds on the merged
RTL, and the integer seeds 10 and 11 of the error streams on W64 layout. Two faults were found at that merge
and fixed: the side constant of a conversion column multiplied an unrequested target constant, so a channel
term of the lift summed unknown values in the simulator's four-state model, and the Shenoy-Kumaresan
micro-operation named constant slot 0 instead of 1.

The targets of modup int (c = 2) and tqscale int (c = 3) at N = 2^12 with 6 Q, 2 P and 7 A primes, coefficient
input and 200 cycles of memory latency are measured from the start cycle to the retire cycle of the record by
``test_behz_perf_modup`` and ``test_behz_perf_tqscale`` on the full-size builds, outside CI, through
``make perf-behz-w64`` and ``make perf-behz-w32``. Their results are also checked as above. On W64 full modup
int took 7,621 cycles against 9,152 and tqscale int 20,088 against 24,461, and on W32 full 4,098 against
4,576 and 10,668 against 12,231.

Key switching is modelled in ``dv/model/rp_ksw.py``. It builds keys from a source and a target secret
(half 1 regenerated by SHAKE128 under the seed, half 0 equal to -a s' + e + P g_j s in every key limb), their
records and digit-constant tables, and computes ksw in two ways. The RNS path follows the specification step by
step: ModUp of each digit by fast basis extension with the v* estimate from the parameter-set reciprocals and the
digit block, the inner product in the evaluation domain with the key words read back from memory, and ModDown
by the P-to-Q extension of the set table. This path gives the model's expected values, bit for bit. The exact
path reconstructs the centered digits and round(s / P) with big integers. ``make test-model`` checks that the
two agree outside the guard band, that a value closest to D_j / 2 takes the estimate's branch, that one digit
block equals the modup conversion table of its base, and the SHAKE128 stream of one chunk against a direct
reading. The engine model runs ksw and auto as
specified; a model test clears ``keyswitch_built`` to check their first checks alone.

Each ksw test also decrypts the stored result in a toy RLWE. The host side of the test encrypts under a
ternary secret s with errors in [-4, 4] and a message of 16 levels, scaled by Delta = floor(Q_l / 16), and
builds the key to s' with the gadget and P. Decryption of the result under s' must return the message, and its
noise must stay within the bound of ``rp_ksw.noise_bound`` plus the fresh error of 4. Key switching adds
(sum_j r_j e_j + d_0 + d_1 s') / P, with \|d_h\| <= P / 2 from the two roundings and \|r_j\| <= 3 D_j / 2 (the
centered digit, off by one multiple of D_j at most inside the guard band), so the bound is
d N (3 D_max / 2) 4 / P + (1 + N) / 2 + 1. The tests use 20-bit Q primes (30-bit at N = 2^14) under one 60-bit P
prime (W64) or two 31-bit P primes (W32), so D_max / P stays small and the bound (514 to 2,257 at N = 2^10)
lies far below Delta / 2. The observed noise on the model is 22 to 39.

The tests of ``dv/tests/test_ksw.py`` run as ``make test-ksw-<build>-<test>`` on both layout-size
configurations, and ``make test-ksw-<build>`` runs them all. They are listed in the following table. The cases
themselves live in ``dv/tests/rp_ksw_cases.py`` and also run on the model alone in ``make test-model``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_ksw_c1_coef``, ``test_ksw_c2_coef``, ``test_ksw_c3_coef``, ``test_ksw_c1_eval``, ``test_ksw_c2_eval``, ``test_ksw_c3_eval``
     - c = 1, 2 and 3 in each domain, l = 2 (W64) or 3 (W32), key level 3, dnum 3, g = 2, w = 2; c = 1 checks o_0 + o_1 s' against x s, c = 3 switches s^2 to s
   * - ``test_ksw_unaligned_pointers``
     - c = 2 in the evaluation domain with bytes 0x28 and 0x18 added to the record's two pointers, which the engine ignores (design review KS7)
   * - ``test_ksw_relinearization``
     - the three polynomials of a tensor product formed on the engine by mul and mac, relinearized with a key from s^2 to s, decrypted against (m_a + e_a)(m_b + e_b)
   * - ``test_ksw_two_secrets``
     - s to s' and then s' to s'', the second ksw reading the first's result
   * - ``test_ksw_every_level_dnum1``, ``test_ksw_every_level_dnum_l``, ``test_ksw_every_level_dnum2``
     - one key of level L = 3 used at levels 3, 2 and 1 with dnum 1, dnum L, and dnum 2, which does not divide L (R4)
   * - ``test_ksw_window_1``, ``test_ksw_window_2``
     - w = g = 1 and w = g = 2 with a key of 6 (W64) or 8 (W32) limb-digits at l = 2 (R1)
   * - ``test_ksw_partial_groups``
     - l = 3 and three digits with g = 1 (W64) or g = 2 and w = 2, 3 (W32), so the partial sums cross groups
   * - ``test_ksw_checks``
     - WINDOW for g = 0, g above the largest group and w = 0 with no traffic on ``key``; ALIGN; WINDOW for w < min(g, d), DNUM for a differing dnum and for two malformed records, and LEVEL for l > L, each with the single record read on ``key``; none with data traffic on ``ct``
   * - ``test_ksw_scratch_sharing``
     - two ksw on one scratch handle back to back, then two on separate scratch handles, all decrypted, with the start and retire cycles and their overlap logged (R3)
   * - ``test_ksw_key_error``
     - SLVERR in the middle of a streamed limb, an ntt and a store alongside that retire OK, the store of dst POISONED
   * - ``test_ksw_ecc_error``
     - a double error armed by ECC_INJECT once the key stream has carried two limbs and a read of the stream is in flight, a store alongside that retires OK, ksw ECC_ERROR (patched into the model), the store of dst POISONED; the test fails if the ksw has retired or its streamed half has ended before the error is armed
   * - ``test_ksw_ecc_error_after_stream``
     - the same double error armed once the stream of the ksw's level has been read, with no stream read in flight and no key beat for 300 cycles, while the inner products and ModDown still run; the test fails if the ksw has retired before the error is armed
   * - ``test_ksw_reset_mid_switch``
     - a reset while the streamed half is on ``key`` and PERF_PRNG_BUSY has moved, a write to CMD_BASE_LO in the first cycle after reset, then the same ksw again, against the model and by decryption
   * - ``test_ksw_timed``
     - one ksw at N = 2^10, l = 3, dnum 3, g = 1, w = 1, 200 cycles of latency, start to retirement and the PERF counters logged (``make perf-ksw-layout``)
   * - ``test_ksw_target_w24``, ``test_ksw_target_w9``
     - full-size builds: N = 2^12, 6 Q and 2 P primes, dnum 3, g = 3, w = 24 and 9, 200 cycles of latency; W64 full fails above 19,968 cycles from start to retirement (``make perf-ksw-w64``, ``make perf-ksw-w32``)
   * - ``test_ksw_n14``
     - W64 full: N = 2^14, 6 Q and 2 P primes, dnum 3, g = 1, w = 2 (R2, ``make test-ksw-n14``)
   * - ``test_sets_behind_ksw``, ``test_sets_behind_auto``, ``test_sets_behind_modup``
     - a load, an ntt and an add on another set queued behind a ksw, an auto and a modup; each must start within 64 cycles of the command ahead (KS3)
   * - ``test_sets_mid_ksw``, ``test_sets_mid_auto``
     - a load, an ntt and an add on another set and other handles written to the ring 1,000 cycles after the largest ksw or auto of the build issued; each must issue within 64 cycles of reaching the decoder and before the key switch has emitted its program, the ntt and the add must reach the lanes before the key switch's last lane micro-operation, and the key switch is checked against the model and by decryption

CI runs six of the layout cases (the decryption, check and error cases) on W32 layout and every other layout case
on W64 layout. The full-size runs are outside CI.
Every layout case passes on both layout builds, against the model and by decryption. The ksw target run is
described in section `Key-switching target`_; ``test_ksw_n14`` passed on W64 full (``make test-ksw-n14``, 105,637 cycles from start to retirement, 5,813 s
of simulation).

Partitioned sets
----------------

The cases of partitioned sets run on ``dv/tb/rp_tb_tiles.sv``, which places T copies of ``rp_top`` (parameter
``TILES``, 2 to 4) in a ring on one clock. Tile t drives ``link_rx_i`` of tile (t + 1) mod T, and the credit
runs back. Each tile has its own reset, AXI4-Lite manager and memories behind ``ct`` and ``key``, so one tile
can be reset alone. With ``LINK_DELAY`` above 0 every flit and credit wire passes through that many registers,
which no reset clears. The testbench also brings out the flit and credit wires of each tile for the monitor.

The environment ``dv/tests/rp_part_env.py`` runs one ``Env`` per tile on its own ports and writes the same
registers and descriptors to every tile. The model is ``dv/model/rp_part.py``: one ``TileModel`` per tile,
which adds the tile registers, the partition words of the table and the tile's own limbs to the one-tile
model, and a group that runs descriptor n on every tile before n + 1 on any. A rescale takes the source limbs
of every tile from the group and computes the one-tile result in big integers, so each tile's expected image
is the one-tile image restricted to its own limbs. Besides the model, every stored image of a data case is
compared with a one-tile ``rp_model.Model`` of the unpartitioned set, whose rows are stretched by 16 so that
its handles, which hold every limb, never overlap where the tiles' do not, and the rescale cases compare each
limb with round(x / (q_{l-d} ... q_{l-1})) of the source integers. ``make test-part-model`` checks the model
against that reference without a simulator.

The link monitor decodes every packet that leaves a tile. It checks the header (kind, reserved bits, data
flits F, or none for READY and a poisoned DATA), that a packet has no idle cycle, that a packet of the tile's
own starts with two credits and a forwarded one with one, that no more than B credits are held (6 on W32
layout, 5 on W64 layout), that a broadcast is never forwarded to its source, that header bit 16 is 0, that the
packets of one exchange come in index order on every link, and that the tag of every DATA packet is that of
the sender's command n. It also keeps every header with its cycle and the cycle at which ``up`` last fell on
each tile, for the cases that take the ring down. At the end of each case every tile is halted and must reach
STATUS.IDLE with DRAINED, no context in flight, no transfer outstanding, and all B credits of its link back.
The monitor does not check the bound on the start of a forwarded packet after its decode, because the decode
is not visible at the ports.

The cases run as ``make test-part-<build>-<case>_t<T>`` (``dv/tests_part.mk``), on W64 layout and on W32
layout where the command exists there. ``make test-part-<build>`` runs all cases of one build. They are given
in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - T
     - What is checked
   * - ``test_link_start``
     - 2, 4 (delay 3)
     - reset values of the link registers, TILE not written while LINK_CTRL.ENABLE is set, a tile with TILE.COUNT 1 that runs a one-tile set with no flit, ``up`` or credit on its link, then the start of the ring, LINK_STATUS.UP on every tile, SEQ_NEXT from SEQ_BASE 0xFFFE across the wrap of 2^16, and PERF_LINK_BUSY against the flits the monitor counts
   * - ``test_basis``
     - 2, 3
     - a partitioned table on every tile with SET_INFO, then T above and below TILE.COUNT, tile 0 not starting at q_0, a share beyond Q, a P share backwards, and largest shares below an own share or above Q and k, each followed by a load on the set, every tile's status from the model
   * - ``test_limbwise``
     - 2, 3, 4 (delay 2)
     - load, ntt, mul, add, sub, mac with and without selects, intt and store with uneven shares, a tile with an empty Q share and tiles with empty P shares, extension none and P, at the set's level and one below
   * - ``test_rescale``
     - 2, 3 (delay 2), 4
     - rescale by d = 1, 2 and 3 with c = 1 to 3 in both domains, directed and random inputs, shares that give the dropped primes different owners (T = 4 has one Q prime per tile); shapes larger than the scratchpad are logged as not run, and the case fails if any d lacks a domain
   * - ``test_refused``
     - 2
     - INVALID (SHAPE) for modup, moddown, tqscale, both int forms, ksw, auto, hoist, hrot and a load with extension A, with every other check of the command passing; REGION and OVERLAP of load, ntt, add and rescale where the own share of tile 1 fits but the largest share does not; rescale INVALID (BUILD) in W32
   * - ``test_poison_one_tile``
     - 3
     - SLVERR on the load of a tile that owns no dropped prime: MEM_ERROR there and the rescale and the store of its result POISONED on that tile alone, because it sends nothing, while the others retire OK with exact limbs; then OK everywhere after a clean load
   * - ``test_failed_broadcast_source``
     - 3
     - CE3 of the plan: the same with the owner of the dropped prime as the failed tile, whose poisoned packets make every tile retire POISONED, at levels 6 and 4 (at level 4 tile 2 holds no limb)
   * - ``test_ecc_owner``
     - 2
     - a double error armed on the owner before the load of a source whose only limb on that tile is the dropped prime, so the rescale reads it when it sends: owner ECC_ERROR with ECC_UNCORR, the other tile POISONED, then OK after a reload
   * - ``test_reset_one_tile``
     - 2, 3 (delay 2)
     - reset of the owner after 12 DATA packets of an evaluation-domain rescale of three polynomials, with an AXI-Lite write in the first cycle after the reset: the others retire LINK_ERROR with LINK_STATUS.DOWN and IRQ_STATUS.LINK, then the restart of the specification and a rescale that passes
   * - ``test_link_not_enabled``
     - 2
     - limb-wise commands OK and a rescale LINK_ERROR with TILE written and LINK_CTRL.ENABLE clear, then OK once enabled
   * - ``test_halt_at``
     - 3
     - HALT_AT on every tile: each reaches STATUS.IDLE at the same RETIRED and stays there for 500 cycles with SEQ_NEXT at the number of the held descriptor, then HALT_AT raised by one issues the held fence and stops in the same way ahead of a rescale, then the cleared bit lets every tile run on
   * - ``test_one_ring_only``
     - 2
     - one rescale more at the front of the owner's ring: the receiver discards the owner's first DATA packet, whose tag is another command's, sets LINK_STATUS.PROTOCOL and goes down, so its two rescales retire LINK_ERROR and the owner goes down with DOWN and IRQ_STATUS.LINK (its two rescales may retire OK or LINK_ERROR); after the restart the next rescale pairs again
   * - ``test_disable_one_tile``
     - 3
     - LINK_CTRL.ENABLE cleared on a receiver after 12 DATA packets of an evaluation-domain rescale of three polynomials: every tile retires LINK_ERROR, the other two with LINK_STATUS.DOWN and IRQ_STATUS.LINK and the disabled tile with neither, and ``up`` falls on the last tile within 2 (T - 1) cycles of the disabled one plus the wire delay; then the restart and an exact rescale
   * - ``test_restart_stale_ready``
     - 2, 3 (delay 2)
     - CE9 of the plan: tile 0 alone issues a rescale, whose READY the peers count, and ENABLE is cleared on tile 0 and, once ``up`` has fallen on every tile, on the others (tile 0 LINK_ERROR, the others DOWN); after the restart the peers get the next rescale 3,000 cycles before tile 0 and must send no DATA in that time, and it retires OK and exact. Then tile 0 is enabled alone and issues a rescale whose READY cannot leave, which retires LINK_ERROR when ENABLE is cleared; ENABLE is set again straight after, and the next rescale pairs in the same way

Every case ran on the RTL of 79c0019, through its make target, two simulations at a time on the shared
machine at a load of 2 to 7. The results on the final tests are given in the following table, with the wall
time of each run. 29 of the 30 runs pass. ``test_disable_one_tile`` fails on the time in which the ring goes
down and is listed in ``dv/known_failures.txt`` (K54); every other check of that case passes.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Wall time, s
   * - ``test-part-w64_layout-test_link_start_t2``
     - pass
     - 95
   * - ``test-part-w64_layout-test_link_start_t4``
     - pass
     - 219
   * - ``test-part-w64_layout-test_basis_t2``
     - pass
     - 86
   * - ``test-part-w64_layout-test_basis_t3``
     - pass
     - 116
   * - ``test-part-w64_layout-test_limbwise_t2``
     - pass
     - 181
   * - ``test-part-w64_layout-test_limbwise_t3``
     - pass
     - 373
   * - ``test-part-w64_layout-test_limbwise_t4``
     - pass
     - 377
   * - ``test-part-w64_layout-test_rescale_t2``
     - pass
     - 263
   * - ``test-part-w64_layout-test_rescale_t3``
     - pass
     - 503
   * - ``test-part-w64_layout-test_rescale_t4``
     - pass
     - 619
   * - ``test-part-w64_layout-test_refused_t2``
     - pass
     - 21
   * - ``test-part-w64_layout-test_poison_one_tile_t3``
     - pass
     - 69
   * - ``test-part-w64_layout-test_failed_broadcast_source_t3``
     - pass
     - 47
   * - ``test-part-w64_layout-test_ecc_owner_t2``
     - pass
     - 17
   * - ``test-part-w64_layout-test_reset_one_tile_t2``
     - pass
     - 53
   * - ``test-part-w64_layout-test_reset_one_tile_t3``
     - pass
     - 92
   * - ``test-part-w64_layout-test_link_not_enabled_t2``
     - pass
     - 39
   * - ``test-part-w64_layout-test_halt_at_t3``
     - pass
     - 92
   * - ``test-part-w64_layout-test_one_ring_only_t2``
     - pass
     - 18
   * - ``test-part-w64_layout-test_disable_one_tile_t3``
     - fails, known (K54)
     - 83
   * - ``test-part-w64_layout-test_restart_stale_ready_t2``
     - pass
     - 25
   * - ``test-part-w64_layout-test_restart_stale_ready_t3``
     - pass
     - 45
   * - ``test-part-w32_layout-test_link_start_t2``
     - pass
     - 59
   * - ``test-part-w32_layout-test_basis_t2``
     - pass
     - 75
   * - ``test-part-w32_layout-test_basis_t3``
     - pass
     - 120
   * - ``test-part-w32_layout-test_limbwise_t2``
     - pass
     - 190
   * - ``test-part-w32_layout-test_limbwise_t3``
     - pass
     - 278
   * - ``test-part-w32_layout-test_limbwise_t4``
     - pass
     - 273
   * - ``test-part-w32_layout-test_refused_t2``
     - pass
     - 14
   * - ``test-part-w32_layout-test_halt_at_t3``
     - pass
     - 54

The first runs on the RTL found faults of the tests only, and these were fixed. The monitor still allowed two
credits in place of B, and ``test_restart_stale_ready`` at T = 3 with a wire delay of 2 cleared ENABLE on
the other tiles before the fall of ``up`` had reached them, so they did not go down as it expected. No other
fault of the design was found. ``test_registers`` of ``test_top.py``, which now also checks the link
registers, SEQ_NEXT, HALT_AT and the HALT_AT bit of CTRL, passes on all four builds
(``make test-top-<build>-test_registers``). ``make test-part-model`` passes (27 checks).

CI runs ``make test-part-ci``: ``test_halt_at`` at T = 3 on both layout builds, whose limb-wise commands (and on
W64 layout rescales on three tiles) are compared with the one-tile reference, and on W64 layout
``test_failed_broadcast_source`` (poison and rescales on three tiles), ``test_reset_one_tile`` at T = 2,
``test_restart_stale_ready`` at T = 2 and ``test_one_ring_only`` (a protocol error). In one run of the six,
two at a time, they took 289 s of wall time and 336 s of CPU time in all: 92, 53, 47, 25 and 18 s on W64
layout in that order and 54 s on W32 layout. Every other target runs in ``make test-full``. Whether the
restart of ``test_restart_stale_ready`` falls inside the drain of the READY queue was not observed, and no
copy of the RTL with stale READY counts was run to show that the case fails on it.

The specification does not say where the SHAPE check of a refused command stands in the order of the checks.
The model places it right after the residency check of the source, and each case of ``test_refused`` makes
every other check pass, so the order does not change the expected status.

Checks that can fail
--------------------

The test lists of the key-switching, automorphism and conversion suites were read for checks that cannot fail:
``dv/tests/test_ksw.py``, ``rp_ksw_cases.py``, ``test_auto.py``, ``test_scale.py`` and ``rp_scale.py`` in full,
and the waits of the unit testbenches of rp_bconv, rp_scale, rp_auto and rp_prng. Every top-level test compares
the completion records, the stored images, RETIRED and IRQ_STATUS with the model after each run, so its
expected values come from the model. The following waits and checks could pass without checking anything and
were changed.

.. list-table::
   :header-rows: 1

   * - Test
     - Before
     - Now
   * - ``test_ksw_ecc_error``
     - ``wait_key_beats`` returned quietly after 50,000 cycles, so the error could be armed after the key stream
     - the wait fails on its limit, and the test fails unless the ksw is still running with its streamed half unfinished when the error is armed
   * - scaling cases (``rp_scale.py``)
     - a command for which the model logged no result returned zero coefficients checked, and an exactness run could loop on it
     - such a case fails with the model's record
   * - ``test_rescale_sweep`` on W32
     - logged INVALID (BUILD) without checking it
     - fails unless the model expects INVALID (BUILD)
   * - ``test_auto_coefficient_domain``
     - passed when no polynomial count fitted the build
     - fails when none ran
   * - ``test_auto_full_n16``
     - returned as passed on a build without N = 2^16
     - fails there; it runs on the full-size builds only

The unit testbenches' waits all fail on their limits. The informational figures of ``test_ksw_scratch_sharing``
and ``test_modup_two_tables`` (start and retire cycles) are logged without a bound, because the specification
sets none.

Scratchpad rows outside the regions
-----------------------------------

Every top-level test also checks that no command writes a scratchpad row outside its regions. The check is in
``dv/tests/rp_rows.py`` and needs nothing from the test. When the environment starts and after each reset, every
row that no live handle covers is filled through a backdoor into the RAM of each bank with a pattern that
depends on the row and the bank. Each half of a bank word is a valid (72,64) SECDED codeword, so a read of a
pattern row by the design gives wrong data rather than an uncorrectable word. The backdoor reaches the
behavioural RAM model and the macro models of ``rp_ram_sp``.

The rows that a command may write are taken from the model as it executes the command. They are the region
of its destination handle after the command (for a raised handle, its whole region of dnum (l + k) limbs) and
every scratch region that the model frees for it. A command that retires INVALID may write no row, and one
that retires POISONED without running may write only its destination region. Once a command may write a row,
the row is no longer checked until the next fill, because a scratch region or the region of a dropped handle
may hold anything. A reset that the model sees outside ``Env.reset`` leaves every row unchecked until the next
fill.

The rows are compared at the end of every test that passed, in every ``Env.check``, and through
``Env.check_rows``. A compare that passes while every submitted command has written its completion record
fills again the rows that commands opened and that no live handle covers, so the commands that follow are
checked against the fill too. The fill is applied in steps of 4,096 words, 1 ps apart, because the simulator
takes a time that grows with the square of the number of deposits in one step. With ``Env.check_rows_each`` set, a test submits its commands one at a time and compares after each. A
failure names the first rows that lost the pattern with the expected and observed words, the first command
since the rows were last seen intact, the commands since then and those in flight. A missing bank or RAM
fails the check. A compare reads 2,048 rows of 8 banks in about 0.3 s of wall time on W64 layout.

The check does not see a write that restores the pattern, a write into rows of a live handle outside the
command's destination and scratch (these rows are compared only by the stores of the tests), or the rows
while a reset in flight is not followed by ``Env.reset``. The gate-level testbench does not use the
environment and has no such check.

Key-switching target
--------------------

The first schedule took 22,318 cycles for the target shape (``make perf-ksw-w64``), against 19,968. Its busy
counters showed no unit at its limit: the lanes took an operation in 16,512 cycles (15,360 of them butterflies),
the key port was busy for 12,719, the conversion array for 12,685 and the key generator for 8,096, while the
transform engine reported 18,415 busy cycles. The difference between the transform engine's busy cycles and its
butterflies pointed at the hand-overs between the transform engine and the element-wise sequencer: the copies of
each digit's own limbs sat between the transforms of every Q limb, and the lane queue drains the transform
pipeline before each element-wise operation and after it. The second schedule emits the copies of a group
together after its ModUp passes, which leaves three hand-overs per command. It took 19,939 cycles, within the
target by 29 cycles, with the transform engine busy for 16,722 cycles and the lanes for the same 16,512. The
remaining idle lane cycles are listed under K21.

The run times of the scaling tests on the integrated RTL are given in the following table, in seconds of wall
time for one ``make test-scale-<build>-<test>`` target, with up to three simulations sharing a loaded machine
of 8 cores. Every test listed passed.

================================== ============== ==============
Test                               W64 layout (s) W32 layout (s)
================================== ============== ==============
``test_modup_sweep``               360            209
``test_moddown_sweep``             439            220
``test_rescale_sweep``             177            13
``test_tqscale_sweep``             643            429
``test_scale_guard_band``          163            195
``test_scale_smallest_eval``       277            112
``test_modup_two_tables``          239            165
``test_basis_between_conversions`` 148            108
``test_scale_checks``              39             43
``test_overlap_elementwise``       139            81
``test_scale_n_changes``           554            379
``test_scale_sets_64_cycles``      132            99
``test_modup_table_error``         47             41
``test_moddown_load_error``        29             25
``test_moddown_ecc_error``         26             21
``test_perf_bconv_busy``           50             39
================================== ============== ==============

The composite rescale cases were timed one at a time on the RTL of ``75105fa``, with a load average below 3,
and are given in the following table as wall time of one ``make test-scale-w64_layout-<test>`` target and
simulated cycles. Every one passed. On W32 layout each of them retires its rescales INVALID (BUILD) in 9 to
16 s. All five passed again on W64 layout on the RTL of ``7fc7690``, which keeps the waits of the program one
adder deep, two at a time (241, 31, 117, 78 and 103 s), and on the RTL of ``ee1d00a`` (267, 40, 127, 102
and 131 s).

==================================== ============== ================
Test                                 W64 layout (s) Simulated cycles
==================================== ============== ================
``test_rescale_composite_sweep``     275            175,628
``test_rescale_composite_checks``    41             26,340
``test_rescale_composite_basis_64``  116            87,136
``test_rescale_composite_n_changes`` 94             70,620
``test_rescale_composite_ecc``       108            83,936
==================================== ============== ================

The whole top-level suite also runs under Verilator on both layout-size builds, as
``make test-vtop-<build>-<test>``. Verilator compiles one model per build (``vtop-model-<build>``), which every
test of that build runs in a folder of its own, and skips the compile when no source has changed. The four
longest tests (``test_busy_slots`` and the three random streams) take 10 to 15 minutes each under Verilator, so
they run there only through ``make test-vtop-<build>`` and ``make test-vtop``. The full-size builds are left
out because they do not compile in Verilator (K9). A test that fails only under Verilator stays in the suite and
is listed in ``dv/known_failures.txt`` with the tag ``verilator``.

Five tests that depend on reset (``test_registers``, ``test_load_store_roundtrip``, ``test_arithmetic``,
``test_reset_mid_traffic`` and ``test_halt_drain_reset``) also run with every flop and memory of ``rp_top``
starting from a random value, on both layout-size builds. The simulator runs each with seeds 1 and 2
(``make test-rand-<build>-<test>-s<seed>``) and Verilator with seed 3 (``make test-vrand-<build>-<test>``). The
scratchpad is not cleared by reset, so these runs pass only if every row is written before it is read.

Exactness
=========

The target is that over 10^5 random coefficients per parameter set, every output of modup, moddown, rescale
and tqscale equals the big-integer result outside the guard band. The parameter sets are the rows of Table 1
of the survey "Efficient Large-Integer Arithmetic for FHE" up to N = 2^16, with full prime lists
(``rt.table1_set``). Their Q primes share the row's log2 Q evenly, at most 60 bits each in W64 and 31 in W32,
and four P primes of the largest size follow. Every prime is NTT-friendly for the row's N. The sets are given
in the following table.

======== =========== ========================== ==========================
N        log2 Q      W64 primes (Q + P)         W32 primes (Q + P)
======== =========== ========================== ==========================
2^12     106         2 + 4                      4 + 4
2^13     214         4 + 4                      8 + 4
2^14     430         8 + 4                      15 + 4
2^15     868         15 + 4                     29 + 4
2^16     1747        30 + 4                     58 + 4
======== =========== ========================== ==========================

The layout-size builds hold 16 primes per set, so the measurement runs on two testbench configurations of
the same RTL in ``dv/tb/rp_tb_top.sv``: ``CFG_SEL`` 4 (W64, 8 lanes, 8 banks, 32,768 rows, 64 primes per set,
largest N 2^12) and 5 (the W32 equivalent with 4 banks and rescale not built). Exactness is a property of each
coefficient, so every set runs at N = 2^10, the largest N at which its handles fit with room for three
polynomials. Each run loads random coefficient-domain sources (the first with the directed inputs), runs one
command, stores the destination and counts coefficients, those inside the guard band and those wrong outside
it.

``make test-exact`` runs every set on both configurations with 10^5 coefficients per set and command
(``EXACT_COEFS`` changes the count) and prints a summary table of build, set, command, coefficients, inside
band and wrong outside the band. A row passes with no wrong coefficient and at least the target count; a
missing result counts as a failure. ``make test-exact-ci`` runs the N = 2^12 set on both configurations with
3,072 coefficients per command and is part of ``make test``.

On W64 the rescale part also runs a composite rescale with d = 2 and with d = l - 1, counted in the rows
``rescale/2`` and ``rescale/<d>``, where the level allows it (l >= 3 for d = 2, and l >= 4 for a d = l - 1
other than 2). A set whose level does not allow one lists it in its result file as not run with the reason,
and the summary prints that line and counts it apart from the passed and failed rows. The N = 2^12 set of W64
has two Q primes, so ``make test-exact-ci`` runs neither composite rescale and reports both as not run. The
file-driven count below runs the same two composite rescales.

``make test-vexact`` and ``make test-vexact-ci`` run the same test module, sets, counts and summary under
Verilator. Verilator compiles one model per exactness configuration (``vexact-model-w64_exact`` and
``vexact-model-w32_exact``), which every run of that configuration uses in a folder of its own, and
``make test-vexact-<name>-<build>-<set>`` runs one set. Each run writes its counts after every command, so a run
stopped from outside keeps what it checked and is reported as stopped. The summary fails a row with a wrong
coefficient or fewer coefficients than the target, and a run that stopped or failed on a status.

The bulk of the count runs on the conversion path alone. ``dv/unit/exact/tb_exact.sv`` holds rp_scale,
rp_bconv, rp_lane_ctrl, rp_ew and rp_lane of the exactness configurations, with a scratchpad model behind the
request ports of rp_ew and rp_bconv. ``dv/unit/exact/test_exact_path.py`` loads the set's tables through the
same broadcast port as the top level, sends each command's coefficient-domain micro-operations and compares
every output with the CRT reconstruction and round() of the model in Python integers, counting the results
inside the guard band, those off by one inside it and those wrong. It stands in for rp_cmd's expansion and
waits, covers the coefficient domain only and models no ECC or bank contention, so the top-level runs keep a
share of every set. ``make test-exact-full`` runs every set on both configurations, smallest first, with
10^5 coefficients per set and command, and ``make test-exact-path-ci`` runs a short count of the N = 2^12 sets.
Driven from Python, this path ran at 150 to 700 cycles per second, too slow for the 37 million cycles of the
count.

The count is therefore run from files, with Python only before and after the simulation.
``dv/scripts/exact_gen.py`` writes into the set's build folder the parameter-set table, and for each scaling
command its program (the conversion and lane micro-operations of one polynomial, the waits between them and,
for modup, the conversion table) and its source polynomials of 1,024 coefficients. The table words come from
the table builders of ``dv/model``. The first polynomial of each command holds the directed inputs of the model
(zero, minus one, plus and minus half the modulus, every residue q - 1, (q - 1)/2 or (q + 1)/2, and values near
one half at 2^-39, 2^-40 + 2^-50 and 2^-60 from it) and those at the edge of the guard band (2^-40 from one
half, and 2^-40 - 2^-50 and 2^-45 inside it). For tqscale they also place t x / Q near one half and y at
2^-40, 2^-40 - 2^-50 and 2^-45 P from plus or minus P/2.

``dv/unit/exact/tb_exact_file.sv`` instantiates ``tb_exact`` and runs under Verilator as a compiled program
(``--binary``, ``-O3`` and C++ ``-O2``, ``--assert``, unknown values assigned and initialized unique, no public
signals). For each command it broadcasts the table, loads each polynomial into the scratchpad model, sends the
program with the polynomial's context and writes every output coefficient to a file. The scratchpad model
withholds its grant on 10% of cycles, drawn by ``$urandom`` from the seed plusarg, so a run is repeatable. A
wait for completions fails after its limit, an error report of the path fails the run, and a
cycle watchdog fails it after 10^6 cycles without a handshake or a completion. ``dv/scripts/exact_check.py``
then reconstructs every source coefficient by CRT in Python integers and compares each output with round() of
the model's big-integer functions (``modup_exact``, ``moddown_exact``, ``rescale_exact`` and
``tqscale_exact``, which do not use the RNS formulas), with the guard band of the interface specification. An
output outside the band must be exact and one inside it may be off by one. The check fails on a missing or
short output file, a line that is not a hex value, a run that exited with an error, a log without its
completion line or fewer than 10^5 coefficients per command.

The count also runs the int forms of modup and tqscale (``modup_int`` and ``tqscale_int``) on every set, with
the set's four P primes taken as its auxiliary base A instead, so that the set stays within 64 primes.
``exact_gen.py`` writes that set as a second parameter-set table (``basis_a.hex``, with k = 0, k_a = 4 and the A
primes at prime indices Q to Q + 3) and the int tables as the interface specification gives them. Their reserved
words hold random values, because the engine must not read them. A modup int program broadcasts its table into
slot 0 and sends the copies of the Q limbs and one ``BOP_ILIFT``. A tqscale int program broadcasts the
fast-floor part into slot 0 and the Shenoy-Kumaresan part into slot 1, each numbered from its own first word as
the table reader numbers them, then sends ``BOP_IFLOOR`` into the scratch and, after a wait, ``BOP_ISK``. The
exponent e of m~ = 2^e is 16 on the W64 sets of N = 2^12, 2^14 and 2^16 and on the W32 sets of 2^13 and 2^15,
and 32 on the others, so that each set runs both ends over the two builds.

On W64 the count also runs two composite rescales, ``rescale_2`` (d = 2) and ``rescale_d`` (d = l - 1). Their
program holds d single-prime passes. Pass t, with m = l - 1 - t, sends ``BOP_LIFT`` at level m + 1 from limb m
into the scratch and waits for it, then sends for each limb i < m one ``LOP_SMUL`` with the constant at
``TBL_RS_QINV`` + m (m - 1)/2 + i, and waits again before the next lift. The first pass reads the source and
every pass writes the destination limbs in place. The directed inputs add one and values next to multiples of
the dropped product and of its half, and ``exact_check.py`` compares each output with one rounding by the
dropped product (``rescale_exact`` with d taken from the command name). A set whose level rules a command out
(l < 3 for d = 2, and l < 4 for d = l - 1, which would otherwise repeat another command) gets a skip file with
the reason instead of a program. Its run target then starts no simulation, and the check and the summary list
the command as not run and count it apart from the passed and failed rows. The check fails a skipped command
whose level would have allowed it, and a command of the run targets that has no row.

The directed inputs of modup int place x_c at either end of the centred range and within 1, Q_l/m~, l Q_l/m~ and
2 l Q_l/m~ of it, every y_s at q_s - 1, and the lift channel at 0, m~ - 1, m~/2 and m~/2 plus or minus one. Its
random inputs are uniform modulo Q_l. The tqscale int inputs X are uniform over the range where \|t X / Q\| stays
L + 2 below B (m_sk/2 - k_a + 1), so that the bound of the specification applies. Its directed inputs add the
ends of that range, X next to (2j + 1) Q / (2t) so that t X / Q lies as close to a half integer as it can,
every y_i at q_i - 1, and 16 values from the whole range modulo Q A.

``exact_check.py`` checks each int output twice. It evaluates the formula of the specification in Python
integers (y_s, c'', r and c' of modup int, and y_i, the fast floor, z_b, Z and alpha of tqscale int). Apart from
that formula, from CRT-reconstructed integers only, it checks that the Q limbs of modup int equal the source and
that its A limbs are the residues of x_c, x_c + Q_l or x_c - Q_l with \|c'\| < Q_l (1/2 + l / m~), and that the
tqscale int result is congruent modulo Q to an integer in [round(t X / Q) - L, round(t X / Q)]. The result is
known modulo Q only, because \|E\| exceeds Q/2 on the sets with few Q primes. This bound is checked for the inputs
inside the range above, and the others are counted apart. A row fails on any output that differs from the
formula or lies outside its bound. The summary gives for modup int how often c' was x_c + Q_l or x_c - Q_l,
and for tqscale int the distribution of u = floor(t X / Q) minus the result.

The exactness targets are given in the following table.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Set
   * - ``make test-exact-ci``
     - the top-level share, 3,072 coefficients per command on the N = 2^12 set of both configurations
     - CI
   * - ``make test-exact-count-ci``
     - the file-driven count on the W64 N = 2^12 set, 3,072 coefficients per command, the four HPS commands and the two int forms, with both composite rescales listed as not run because the set has two Q primes; 126 s of CPU from a clean build folder on commit ``f88d442`` before the int forms were added, 118 s of it the compile of its own program at C++ -O1
     - CI
   * - ``make test-exact-path-ci``
     - the cocotb share of the conversion path, 2,048 coefficients per command on the N = 2^12 set of both configurations
     - ``make test-full``; CI runs the same commands at the top level (``test-exact-ci``)
   * - ``make test-exact-count-mutant``
     - the CI share of the count on a copy of the RTL whose quotient estimate adds one quarter instead of one half before its floor; passes only when the check reports wrong coefficients outside the guard band
     - ``make test-full``
   * - ``make test-exact-count``, ``make test-exact-count-<build>-<set>``
     - the count, 10^5 coefficients per set and command (100,352) on every set of both configurations, the int forms and the W64 composite rescales included, with the summary table of ``make test-exact-count-summary``; ``COUNT_JOBS`` sets the runs at a time
     - measurement, in neither set
   * - ``make test-exact``, ``make test-vexact``, ``make test-exact-full``
     - the earlier measurements at the top level and on the cocotb path
     - measurement, in neither set

The measurement is given in section `Exactness results`_, and its state in the following table.

.. list-table::
   :header-rows: 1

   * - Measured by
     - Configuration
     - Simulator and time
     - Result
   * - ``make test-exact-ci``, ``make test-vexact-ci`` and the per-set targets with ``EXACT_COEFS=1024``
     - 8 lanes, full prime lists, N = 2^10 (``CFG_SEL`` 4 and 5)
     - the simulator and Verilator, 1 hour 30 minutes with at most four runs at a time
     - 3,072 coefficients per command on every command of the N = 2^12 to 2^14 sets and on part of the commands of 2^15 and 2^16, none wrong
   * - ``make test-exact-full`` (``make test-exact-path-w64_exact-12`` and its parts)
     - the conversion path of the same configurations, driven from Python
     - the simulator, one run at a time
     - 100,352 coefficients per command on the W64 N = 2^12 set, none wrong; the other sets not reached
   * - ``make test-exact-count``
     - the conversion path of the same configurations, driven from files
     - Verilator, 21 minutes with three runs at a time on commit ``f88d442`` (final RTL of main), and 54 minutes on one core on commit ``b8e162a``
     - 100,352 coefficients per command on every set of both configurations, none wrong outside the guard band and none inside it beyond the off-by-one, on both commits
   * - ``make test-exact-count-<build>-<set>``, int forms
     - the conversion path of the same configurations, driven from files, each set with its P primes as A
     - Verilator, 33 minutes with two runs at a time (the HPS commands of the N = 2^12 to 2^14 sets included), on the RTL of the integer passes before it reached main (``3a9fd36`` and ``ca0a46b``)
     - 100,352 coefficients per command on every set of both configurations, none different from the formula and none outside the bounds
   * - ``make test-exact-count-w64_exact-<set>``, composite rescales
     - the conversion path of the W64 configuration, driven from files
     - Verilator, 43 minutes with three runs at a time on commit ``f7c3c3d`` for the N = 2^13 to 2^16 sets
     - 100,352 coefficients per command with d = 2 and d = l - 1 on the N = 2^13 to 2^16 sets, none wrong; not run on the N = 2^12 set, which has two Q primes

CI and extended runs
====================

``make ci`` runs the CI set of tests (``make test``), lint, the elaboration checks, the formal proofs and the
mutants in one ``make -j`` over ``nproc`` jobs, and then merges the coverage data and reports it. The tests are
listed longest first (``CI_FIRST`` in the Makefile), because make starts the targets of a list in its order,
and the short steps, the proofs and the mutant rows then fill the cores around the long ones. The mutant rows of
the slowest testbenches (the hoist case set, rp_bconv, rp_dma, rp_cmd and rp_csr) start first. A check that runs for more than
2,400 s (3,600 s for a coverage model, 5,400 s for a full-size transform run, 3,700 s for a mutant, 660 s for a proof) is stopped and counted as failed,
and CI fails when fewer mutant rows are recorded than the table holds or when no proof is recorded.

Every step records its counts, its wall time and its CPU time (user and system seconds of its processes, from
``/usr/bin/time``) in ``build/ci_counts.txt`` and on its PASS or FAIL line. The summary of ``make ci`` gives the
CPU time of all steps and the ten costliest before its ``N passed, N failed`` line. The runner stops the
simulation of a killed mutant with its process group at the first failed test. It adopts those processes as
their subreaper and reaps them, so their CPU time is counted in the row.

The CI set holds the runs that find faults fastest, with every test present once. It contains the following:

- every unit testbench under Verilator with coverage (``make cov-<target>``); the rp_bconv unit testbench on
  both layout builds and the rp_dma unit testbench run these on the RAM macro models
  (``make cov-test-bconv-<build>-macros``, ``make cov-test-dma-macros``), which makes them their macro-model runs
  as well;
- the rp_prng unit tests at one core on W64 layout and both full-size builds (``make test-prng-one-<build>``,
  the rate tests left out), the transform case ``test_dependent_chains`` and two transform cases with the macro
  models on the simulator, and the automorphism unit up to N = 2^16 on W64 full;
- every top-level case of CI on W32 layout under Verilator with coverage, from one compiled model, and the rest
  of the top-level cases on W64 layout on the simulator, with ``test_registers`` on both full-size builds and
  ``test_load_store_roundtrip`` (W64 layout) and ``test_arithmetic`` (W32 layout) with the macro models on the
  simulator;
- the first seed of the random streams and of the error streams on W64 layout, and the keyed seed 6 with
  backpressure on W32 layout under coverage, for the AXI cover points;
- the queue tests of ``dv/tests/test_queues.py`` on W32 layout under coverage;
- the five random-start cases on the W32 layout coverage model with seed 3 (``make cov-vrand-w32_layout-<case>``);
- the CI shares of the exactness runs (``make test-exact-ci``, ``make test-exact-count-ci``);
- the rule test of the runner (``make test-sim-rule``, section Known issues);
- the CI share of the partitioned-set cases (``make test-part-ci``, section Partitioned sets);
- the eleven proofs of ``make formal`` and every mutant row.

A coverage run is the same cocotb test as its simulator run, so the suite keeps every test and each test runs
once in CI. ``make test-full`` runs the CI set and every other test target: the simulator runs of the tests
that CI takes under coverage (the rp_bconv and rp_dma macro-model runs among them), the exponent sweeps of the
automorphism, the busy slots of W32 layout, the transform throughput case, every transform case on both full-size builds
(``make test-ntt-full``), ``make test-vtop``,
``make test-seeds``, ``make test-macros`` and ``make perf``. ``make coverage-w64`` runs the W64 layout share
under coverage, outside CI, because its model did not finish compiling within the step limit on the loaded
machine.

The make target that runs each test in CI is given in the following table. The cases of a family that CI
leaves out run in ``make test-full`` under the same target names.

.. list-table::
   :header-rows: 1

   * - Tests
     - Target in CI
     - Only in ``make test-full``
   * - unit testbenches rp_lane, rp_ew, rp_spad, rp_ram_map, rp_fifo, rp_cmd, rp_csr, rp_scale, rp_auto
     - ``cov-test-<unit>`` (layout builds for rp_scale and rp_auto), ``test-auto-unit-w64-16``
     - ``test-<unit>``, ``test-<unit>-macros``, ``test-scale-unit-w64``, ``test-auto-unit-<w64|w32>``,
       ``test-auto-unit-w32-16``
   * - rp_bconv and rp_dma unit testbenches
     - ``cov-test-bconv-<layout build>-macros``, ``cov-test-dma-macros``
     - ``test-bconv-<build>``, ``test-bconv-<layout build>-macros``, ``test-dma``, ``test-dma-macros``
   * - rp_prng unit testbench
     - ``cov-test-prng-w32_layout``, ``test-prng-one-<build>`` but W32 layout
     - ``test-prng-w64_layout``, ``test-prng-w64``, ``test-prng-w32``, ``test-prng-one-w32_layout``
   * - rp_link unit testbench, ``test_link.py``
     - ``cov-test-link-w32_layout-t3``, ``cov-test-link-w64_layout-t3``, ``test-link-w64-t3``,
       ``test-link-w64_layout-t2``, ``test-link-w64_layout-t4``
     - ``test-link-<layout build>-t3`` and the other rings of ``make test-link-all``
   * - transform cases of ``test_ntt.py``
     - ``cov-test-ntt-<case>``, ``test-ntt-test_dependent_chains``,
       ``test-ntt-test_mixed_stream-macros``, ``test-ntt-test_skip_and_error-macros``,
       ``cov-test-ntt-full-test_limb_groups``
     - ``test-ntt-<case>``, ``test-ntt-test_throughput``
   * - top-level cases of ``test_top.py``
     - ``cov-test-top-w32_layout-<case>`` for the cases of ``TOP_CI_W32``, ``test-top-w64_layout-<case>`` for the
       others, ``test-top-<w64|w32>-test_registers``
     - the other build of each case, ``test_busy_slots`` and the stream seeds 2 and 3 on both builds
   * - error streams, ``test_errors.py``
     - ``test-err-w64_layout-test_errors_seed1``, ``test-err-w64_layout-test_errors_skips_before_ksw``,
       ``cov-test-err-w32_layout-test_errors_seed6_keyed_backpressure``
     - the other seeds and builds
   * - scaling, ``test_scale.py``
     - ``cov-test-scale-w32_layout-<case>`` for the sweeps and ``test_scale_checks``,
       ``test-scale-w64_layout-<case>`` for every other case and ``test_rescale_sweep``
     - the other cases of both layout builds
   * - key switching, ``test_ksw.py``
     - ``cov-test-ksw-w32_layout-<case>`` for the cases of ``KSW_W32_CI``, ``test-ksw-w64_layout-<case>`` for the
       others
     - the other build of each case, the full-size cases
   * - automorphism, ``test_auto.py``
     - ``cov-test-auto-w32_layout-<case>`` for every layout case but the sweep,
       ``test-auto-w64_layout-test_auto_coefficient_domain``
     - the W64 layout cases, the sweeps (``test-auto-<build>-exponents-<n>``), ``test_auto_full_n16``
   * - queues, ``test_queues.py``
     - ``cov-test-queue-w32_layout-<case>``
     - the W64 layout cases
   * - design review, ``test_review.py`` and ``test_review_lanes.py``
     - ``test-review-w64_layout-<case>`` for every case that passes
     - the W32 layout cases, ``test_lanes_engine_backlog`` (K39)
   * - random start
     - ``cov-vrand-w32_layout-<case>``
     - ``test-rand``, ``test-vrand``
   * - exactness
     - ``test-exact-ci``, ``test-exact-count-ci``
     - ``test-exact-path-ci``, ``test-exact-count-mutant``
   * - rule test of the runner, ``dv/unit/simrule``
     - ``test-sim-rule``
     - none
   * - partitioned sets, ``test_part.py``
     - ``test-part-ci``: ``test_halt_at`` on both layout builds, ``test_reset_one_tile``,
       ``test_failed_broadcast_source``, ``test_restart_stale_ready`` and ``test_one_ring_only`` on W64 layout
     - the other cases and ring sizes of ``test-part-<layout build>``

The CPU time of the CI steps is given in the following table, before and after the changes that folded the
macro-model runs of rp_bconv and rp_dma into their coverage runs. Each step was run alone or two at a time
with ``/usr/bin/time`` on the shared 8-core machine at a load of 4 to 16, one compile job per Verilator model.
Every step of the set was measured except 15 of the 35 design review cases, which are estimated from the mean
of the 20 measured ones (35 s), and the plain coverage runs of rp_bconv, which no longer run in CI and are
estimated from the wall times of the CI run below (200 s at W64 layout and 80 s at W32 layout). The mutant rows
count only their processes that finish (the surviving rows M07, M43, M49, M62 and M94 run their whole test);
13 rows killed at their first failed test took 1 to 26 s each. The coverage merge and report were not measured.

.. list-table::
   :header-rows: 1

   * - Steps
     - Count
     - CPU s before
     - CPU s after
   * - coverage model of W32 layout (``cov-model-w32_layout``)
     - 1
     - 294
     - 294
   * - W32 layout top-level cases on the coverage model
     - 42
     - 1,353
     - 1,323
   * - rp_bconv (both layout builds) and rp_dma unit coverage runs
     - 3
     - 428 (280 estimated)
     - 556
   * - rp_bconv (both layout builds) and rp_dma macro-model runs on the simulator
     - 3
     - 461
     - in ``make test-full``
   * - other unit coverage runs
     - 12
     - 677
     - 677
   * - transform unit coverage models and cases
     - 9
     - 244
     - 232
   * - other unit macro-model runs on the simulator
     - 13
     - 221
     - 221
   * - W64 layout top-level, random-start, error-stream and automorphism cases, two top-level macro-model cases
     - 28
     - 859
     - 888
   * - scaling cases, W64 layout
     - 16
     - 474
     - 474
   * - key-switching cases, W64 layout
     - 21
     - 769
     - 769
   * - design review cases, W64 layout
     - 35
     - 1,237 (530 estimated)
     - 1,237 (530 estimated)
   * - full-size runs: ``test_registers`` and the automorphism unit to N = 2^16
     - 4
     - 182
     - 182
   * - transform and key generator on the simulator, ``make test-model``
     - 3
     - 117
     - 117
   * - exactness shares (``make test-exact-ci``, ``make test-exact-count-ci``)
     - 6
     - 223
     - 223
   * - lint (Verilator and slang on four builds)
     - 8
     - 304
     - 304
   * - elaboration
     - 4
     - 7
     - 7
   * - formal proofs
     - 9
     - 270
     - 270
   * - mutant rows (survivors counted)
     - 91
     - 239
     - 239
   * - total
     -
     - 8,359 (139 min)
     - 8,013 (134 min)

The costliest steps after the change are the coverage model of W32 layout (294 s), the rp_bconv coverage run
on the macro models at W64 layout (221 s), the same of rp_dma (216 s), the rp_cmd coverage run (154 s), the
keyed error seed 6 on the coverage model (146 s) and the coefficient-domain automorphism case on it (120 s).
The coverage runs of rp_dma and rp_bconv take longer on the macro models than on the behavioural RAM model
(216 s against 148 s for rp_dma), so the fold saves less than the macro-model runs it replaces. Their line and
branch coverage of their own unit is the same in both runs (rp_dma 302 of 312 lines and 277 of 284 branches,
rp_bconv 253 of 253 lines and 160 of 160 branches alone at either layout build), and the rp_dma run hits the
same 12 of its 27 bound cover points. Only the behavioural branch of ``rp_ram_1r1w`` is left out of those runs,
and the top-level coverage runs reach it. ``make coverage-report`` over the runs of the changed CI set (all but
the 15 design review cases above) passed with 98.3% of lines and 98.6% of branches, every unit at 92.6% of
lines or more, and 120 cover points hit or waived. Mutant M13 (rp_dma) failed six tests of
``make cov-test-dma-macros``. Mutant M34 (rp_bconv) fired assertions there from 30 ns on, but its first test
had not ended after 900 s, which is no kill, so the rp_bconv rows keep ``test-bconv-w64_layout`` on the
simulator, which their mutant steps run in CI. Compiling the brief unit models without optimization was tried: the
rp_lane model compiled about 25 s faster and its tests ran 29 s longer, and the rp_auto model was not faster,
so only the full-size transform model, whose case runs for about a second, is compiled that way
(``--quick-build``, 85 s in place of 91 s).

``.ci/run`` of the landed tree, from a fresh clone with an empty home folder and alone on 8 cores, took
43 minutes 9 seconds and 298 minutes of CPU time (17,462 s user, 425 s system, ``/usr/bin/time -v``) and ended
with ``978 passed, 0 failed``. Its longest steps were the rp_bconv macro-model runs (574 s at W64 layout and 340 s
at W32 layout) and their coverage runs (487 s and 230 s). The same steps took 2 to 3.5 times less wall time in the
measurements above, and the table's total before the change is 139 minutes against the 298 minutes of that run,
so a CPU second of the table stands for about 2.1 of that run. At that rate the change removes about 4%, to an
estimated 286 minutes. The half hour and the 150 minutes of CPU
time that keep a two-core machine within the 120 minutes of a CI run are not met by this estimate (K26).

The CI runs of earlier states of the tree are described below, in order.

With the conversion units, the scaling tests and the conversion unit tests joined the CI set. ``.ci/run`` from a fresh clone with an empty home folder and
``nproc`` jobs then took 24 minutes 17 seconds on the same shared machine and ended with ``442 passed, 2 failed``;
all 37 mutant rows were killed. The two failures were the random-start Verilator runs
``test-vrand-w32_layout-test_registers`` and ``test-vrand-w32_layout-test_halt_drain_reset``: the shadow-sum
assertions of the conversion column fired on the random state before reset. They now have ``disable iff`` on
the reset, and both runs, ``make lint-verilator-w64_layout lint-verilator-w32_layout`` and
``make test-bconv-w64_layout`` passed after the change. That run also lost the Verilator lint of W64 full to the
out-of-memory killer while other runs shared the machine, so the two full-size lints now take turns on a lock
(K16); alone, W32 full took 430 s and W64 full 555 s. ``.ci/run`` was not repeated.

With key switching and the automorphism, the ksw, auto, key-generator, key-stream and permutation tests and
14 more mutant rows (51 in all) joined CI. ``.ci/run`` from a fresh clone with an empty home folder and ``nproc``
jobs took 52 minutes 57 seconds on the same machine, which one full-size simulation shared, and ended with
``702 passed, 1 failed``. That is above the half hour that CI aims at; the longest targets were the exponent
sweep of the automorphism at N = 2^10 (950 s) and the mutants of the inner-product reads (487 and 562 s). The
failure was the mutant target M05, reported as gone: its line now stands twice in ``rp_cmd_decode.sv``, so the
runner could not place it. The row's line number was moved to the line (``dv/mutants/README.rst``), and
``make mutant-M05`` then killed it. Every other row was killed, except M49 (proved equivalent) and M43
(waived with its reason), which survived as listed in ``dv/mutants/waived.txt``. ``.ci/run`` was not repeated after that change.

The CI run of this release (``.ci/run`` from a fresh clone with an empty home folder, 8 cores, other runs
sharing the machine for part of the time) took 52 minutes 12 seconds and ended with ``854 passed, 10 failed``.
Three failures were the testbench assertions ``held_until_grant`` of the rp_ew and rp_bconv unit testbenches
under Verilator, which compared the unused write data of read requests; they now hold only the used fields, and
``make cov-test-ew``, ``make cov-test-bconv-w32_layout`` and ``make cov-test-bconv-w64_layout`` passed again.
Four were random-start runs on the coverage model (K32); those cases run on the simulator again, and the two
W32 layout runs passed there (``make test-rand-w32_layout-test_reset_mid_traffic-s1``,
``make test-rand-w32_layout-test_load_store_roundtrip-s1``). Three were cover points: two named with the wrong
case in the list of known misses, and sub in the evaluation domain on W32, now listed there (K24). The run was
made before the fix of the twiddle build pointer (K25), which was checked by its own targets afterwards.
``.ci/run`` was then run again on the final tree, from a fresh clone with an empty home folder: it took
42 minutes 15 seconds and ended with ``854 passed, 0 failed``, every mutant row killed or waived and every
proof passed.

After that run the CI set was cut where a case ran twice or where a target is a measurement: the W64 layout
copies of the ksw and automorphism cases that CI runs on W32 layout, the keyed error seed 5 (the keyed family
keeps seed 6), the W32 layout busy slots, the transform throughput case and the Verilator runs of
``test-vtop-ci``, whose model the coverage model replaces. All of them stay in ``make test-full``. The queue
tests, the random-start cases on the coverage model and the full-size transform coverage run joined CI. A whole
run was not repeated; the estimate and the step times are in the results (section CI time).

Cover points
============

Line and branch coverage is measured by Verilator over the same cocotb testbenches (``make coverage``). A
coverage run is an existing test target run under Verilator with coverage instead of the simulator, so CI
collects the data from its own runs: the unit testbenches, the transform cases and the W32 layout top-level
cases of CI run that way, and the W64 layout share runs in ``make coverage-w64``. ``make coverage-report`` merges
every ``coverage.dat`` and reports lines and branches of ``rtl/`` per unit (by file prefix) and in total against
90%. The random-start cases run on the same coverage model with seed 3 (``make cov-vrand-w32_layout-<case>``),
and the grouping of several limbs into one transform tile, which only the full-size builds have, is reached by
``make cov-test-ntt-full-test_limb_groups`` at W64 full with the behavioural lanes.

The cover points of the test plan are sampled from what the block did. ``dv/tests/rp_cover.py`` sorts each
command into its points when the model runs it (its domain, its key record, whether its inputs reach a guard band)
and hits them only when the block's completion record for that command arrives in memory: the status and invalid
reason are those of the record, and a point that needs the command to succeed is hit only on an OK record. The
points are every command on both builds in each domain in which it can retire OK, each status and invalid reason,
N changing between adjacent commands, dnum = 1, dnum = L, L not divisible by dnum, w = 1, w below g, g below the
active digits, k = 2N - 1 and k = 5^r, coefficients inside the guard band for each scaling command, an SLVERR in
each phase of a ksw (record, digit table, key stream) and an uncorrectable ECC error before, during and after its
key stream, backpressure on every AXI channel as seen at the memory models and the register port, and HALT and
reset under traffic. For hoist and hrot they are each invalid reason that the command can raise, each
status, hrot with k = 1, 2N - 1 and 5^r, g below d, d above the largest group and w = min(g, d), a raised
handle named by another command (SHAPE) and replaced by a creating command, and two and four hrot in flight
together on one raised handle, told from the start and retire cycles of their records. The CI cases of
``test_hoist`` hit all of them but a hoist that retires ECC_ERROR, which only ``test_hoist_ecc_source`` in
``make test-full`` reaches, so that point is a known miss in ``dv/coverage/known_misses.txt`` (K40). ``dv/tb/rp_cov_bind.sv`` binds cover properties to the ports of every FIFO and command queue
of the top level (full) and to the window credits of the key streams (at 0 and at w). The coverage runs of the
rp_cmd and rp_dma unit testbenches carry the same binds, because only there can a test hold a unit's ready or a
single bus channel while work queues behind it. The rp_dma run and the rp_bconv runs of CI use the RAM macro
models (``make cov-test-dma-macros``). A unit instance counts for the top-level point of the same path,
and the report names the runs that hit each point. A point that no run hits fails the report.

A point is waived in ``dv/coverage/exclusions.txt`` only where it cannot be reached by construction, with the
reason: the status UNSUPPORTED, the guard band of rescale (which has none), backpressure on ``ct`` B (the engine
holds BREADY high), the write FIFOs of the key port and of the second read client of each port (which never
receive a write), three command FIFOs that never queue more than their depth, and five queues that their
producers cannot fill. Each of the last five has an assertion in the RTL that checks its bound in every
simulation, as given in the following table.

.. list-table::
   :header-rows: 1

   * - Queue
     - Bound
     - Assertion
   * - key and generator queues of rp_cmd (4 deep)
     - six stream micro-operations would have to wait, each behind the unstarted stream of an earlier ksw, whose conversion steps fill the 36 entries of the conversion queue first
     - ``stream_queues_open`` (rp_cmd)
   * - read tags of the ct store (8 deep)
     - the scratchpad returns every granted read RP_SPAD_LAT (4) cycles later
     - ``tags_within_latency`` (rp_dma_store)
   * - write responses of the ct store (42 deep)
     - a burst holds one of the 40 write credits from its AW to its response and leaves one cycle after it, so 41 at most
     - ``resps_within_credits`` (rp_dma_store)
   * - W order of the ct port (40 deep)
     - the 32 bursts of the store's burst FIFO, 4 bursts with a beat in its beat FIFO and the 2 writes of the client, so 38 at most
     - ``wq_within_sources`` (rp_dma_write_issue)

The assertions are checks in simulation, not proofs. ``test_queue_bound_key`` and ``test_queue_bound_prng`` of
the rp_cmd unit and ``test_store_w_bound`` of the rp_dma unit drive the first and the last bound (the W order
FIFO reaches 34). The package functions that
run only during elaboration are excluded from the line figures, and package functions that no module calls are
excluded as dead code and reported for removal. Misses that remain are listed in
``dv/coverage/known_misses.txt``, each with its reason, and are reported without failing CI, as known failures
are (known issue K24). The figures are given in the results (section Coverage).

Mutants
=======

``dv/mutants/mutants.csv`` holds 99 deliberate one-line test bugs drawn across the units, 49 in control logic
and 50 in data paths, each with the make target of the test that must catch it. ``make mutants`` applies each
to a copy of the RTL and runs that test (``dv/mutants/README.rst``). Rows were added for the new modules and
lines of this release (the read issue of the DMA port, the shared key-stream walk, the product placement of the
multipliers, the conversion front end and term sequencer, the load and store walker, the sliced row buffer of
rp_auto). Eight rows (M96 to M103) were drawn on the lines of rp_cmd that the hoisted rotations added or
changed, with ``draw_mutants.py --since f08b088``: four on the decode, checks and raised handle, run by
``make test-cmd``, and four on the programs, run by ``make test-hoist-set-w32_layout`` (seven hoist cases in one
simulation). Because rp_cmd_compose is a new file, its draws can fall on lines that moved there from
rp_cmd_decode. M100, which permutes two more polynomials into the scratch of an hrot, survived the cases
until ``test_hoist_c*`` checked a guard handle after the scratch region. Two rows left the table because their lines are gone (M32 and M36), and the rows whose lines moved to
new files point there. Survivors were answered with new tests, except those listed in
``dv/mutants/waived.txt``: M07, M49, M94, M96 and M116 were proved equivalent to the original, M43 is waived with its reason,
and M62 is waived as equivalent by reasoning because its proof did not finish (K29). M116 changes a reset value, which
register pairing cannot prove, so it was proved by the miter from reset of ``prove_equivalent.sh --miter``.
Four rows (M117 to M120) were drawn on the lines of the DMA load and store engines that the cut at 1 KiB
boundaries changed, with ``draw_mutants.py --since a51e726``, and all four fell in rp_dma_load. Assertions of
rp_dma_load caught M118 and M119 in the existing cases of ``make test-dma``. M117, which drops the tail read of a
stopped image off a 1 KiB boundary, survived until ``test_read_error_offset`` placed read errors in such images.
M120, which holds a read back until more than its beats are free, survived until ``test_load_buffer_full``
checked that held row writes let the reads fill all 64 slots of the ct load buffer. M13 and M72 left the table
because the rewrite removed their lines.

Results
=======

The figures below were measured by the named make targets on the release's RTL.

.. include:: results.rst

Known issues
============

Each line gives an issue and its reason. Failing tests listed here stay in the suite and are named in
``dv/known_failures.txt``, which keeps them from failing CI.

A run is judged from the cocotb results file and the simulator's messages. Every failed assertion or
``$error`` that the simulator reports is placed in the test whose span of simulation time holds it, and that
test fails. A failure inside a known failure is part of that failure. A failure that lies in no single test, a
message that cannot be read, and a non-zero exit status of the simulator without such a message each fail the
run. Every run that holds a known failure reports how many assertion failures fired and in which tests.
``make test-sim-rule`` checks the rule in CI on a testbench of its own (``dv/unit/simrule``) through both
runner commands. It passes only when the case whose assertion fired fails with a non-zero exit status, and
when a failure inside the listed known failure is reported as part of it.

.. include:: known_issues.rst
