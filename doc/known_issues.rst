.. known issues, included by verification.rst

The known issues are listed in the following table.

.. list-table::
   :header-rows: 1

   * - No.
     - Issue
     - Reason or state
   * - K1
     - A transform still waits for the retirement of a transform that writes its source when it is not in place, or when two writers of its source are in flight. The transform pipeline then drains and refills between them, about 320 cycles at N = 2^12 (W64 full).
     - The writer's outcome stands for the poison of the transform behind it only when that transform is in place behind a single writer, so other dependent pairs keep the retirement order.
   * - K2
     - Closed. ksw and auto retired UNSUPPORTED.
     - The key generator, the key streams, the digit and inner-product passes, the key-switching program and the automorphism unit are built, and both commands run on both builds (``make test-ksw-<build>``, ``make test-auto-<build>``).
   * - K3
     - Place and route, equivalence and the gate-level test are incomplete. ``make pnr`` takes the layout-size builds unit by unit; 10 unit runs pass every criterion and are proved equal to their RTL (csr, lane_ctrl, auto and ew on both layout builds). rp_dma at W64 layout misses hold by -149.7 ps (WC) and -56.4 ps (BC), and its equivalence check is undecided. rp_scale at W64 layout ends with 3,423 router DRC violations after two attempts. The cmd, ntt, lane, bconv and prng units of both builds and the scale, spad and dma units of W32 layout were not run. The synthesized netlists were not simulated.
     - Whole layout-size tops are 1.5 million (W32) and 2.6 million (W64) cells, and one unit of 212,000 cells took 47 minutes and 4.3 GB in layout, so the builds are taken unit by unit. The DMA's hold repair found its rows full (7,675 fixes); a second attempt with a larger die was not made. 3,362 of the 3,423 violations of rp_scale lie within 3 um of a fakeregfile_128x64 macro, whose M4 supply stripes start closer to the edge than those of the macros that route cleanly (inferred from the LEF, not proved); the same macro kinds are used by scale, ntt, cmd, lane, spad and prng. The DMA's reference keeps 192 store-buffer macros of the key port that synthesis removes as unread. The simulator's compile of a layout-size netlist passed 10 GB and was stopped, so the gate-level test (``make test-gate-<build>``) ran on the RTL top only, to check its harness. Formal proofs now run (``make formal``) and coverage is measured (K24).
   * - K4
     - Only part of the top-level suite runs on the full-size builds. CI runs the register test on both. Busy slots at 2^12 and the DMA rate on W64 full run in ``make test-full`` and ``make perf``.
     - The full-size builds simulate at 40 to 85 cycles per second. The full measurements are ``make perf``, outside CI; busy slots at 2^16 were not measured, and on W32 full they were measured at 2^12 and 2^14 only.
   * - K5
     - At 500 cycles of latency back-to-back loads on ``ct`` reach 0.985 beats per cycle at the port and 0.982 by PERF_DMA_CT_BUSY, short of one beat per cycle. ``test_dma_rate`` checks each figure against 0.98 and passes. Stores reach 0.998 or more, and at 200 cycles both reach 0.998 or more.
     - Each of the 32 buffer slots of the load engine carries a chunk of 16 beats around a loop of about 521 cycles at 500 cycles of latency. A slot is released when the last row of its chunk leaves the buffer output, one cycle after the buffer read, because that row can still be read again (K6). The key port carries only parameter-set tables at the top level, which are limited by their 64-beat buffer and their consumer of one word per cycle rather than by the port (reasoned, not traced), so its image rate is measured by ``make test-dma`` alone.
   * - K6
     - The RAM macros hold read data for one cycle only. The full-size top level was simulated neither with the macro models nor with the behavioural model described here.
     - The behavioural RAM model now does the same. After the cycle of valid read data it drives X (a random word under Verilator) until the next read, so every test checks for the dependence. Three were found and fixed. rp_dma_load lost a row that stalled before its scratchpad write, which failed ``test_arithmetic`` on W32 layout with the macro models. rp_cmd_decode used the handle metadata of a waiting command after its only read, which the new model caught in ``test-cmd`` and at the top level. rp_cmd_retire used a record in COMPOSE after its read cycle, which was found by reading the code. All three now read again while the data is in use. rp_dma_load also releases the buffer slot of a waiting row only when the row moves on, because a new read could otherwise refill the slot first. The table and the records of rp_cmd are flip-flops in the netlist, so only the DMA fault affected the netlist. ``test_row_stall`` of ``make test-dma`` refuses every row write for its first 1 to 24 cycles. The random grant stalls of the other DMA unit tests do not reach the case at W64 full, the configuration that ``make test-dma`` runs: with the row left unread only ``test_row_stall`` failed, and it also failed with the slot released at the buffer read. Every unit test passed with the new model and with the macro models when the model was introduced. With the present rp_dma_load, ``test-dma`` and ``test-fifo``, the unit tests that contain the DMA, and ``test_arithmetic`` and ``test_load_store_roundtrip`` on both layout builds pass with both models (the make targets ending in ``-macros``). ``test_busy_slots`` on both layout builds passes with the new model, with the busy-slot figures unchanged.
   * - K7
     - Closed. A created destination that overlapped its own source at a row offset gave undefined results in rp_ew.
     - The specification now rejects such a command with INVALID (OVERLAP), for the element-wise commands and for ntt and intt into a separate destination. ``test_overlap_elementwise`` (``make test-scale-<build>-test_overlap_elementwise``) checks it at the top level, and the rp_cmd unit test (``make test-cmd``) checks the reason among the invalid reasons.
   * - K8
     - Static timing of the bare synthesized netlists misses the clock on unbuffered high-fanout nets. The worst now are the load-buffer read enables of rp_dma driven from the scratchpad grant input (-18,587 ps at W64 full, fan-out 192; -1,869 ps at W64 layout, ``make synth-dma-w64``), the enables of the local transform buffers of rp_ntt (180 macro pins each), the read address of the rp_auto row buffer (K22), one per-bank copy of the twiddle seed address (-1,569 ps, 33 pins, ``make synth-twf-w64``) and the scratchpad write enables. The mapped 16x16 multipliers leave Booth-encoder fan-out of 15 to 31 unbuffered, so the bare slack of one lane slice, one conversion column and one twiddle multiplier fell to -215, -584 and -167 ps (``make synth-unit-rp_lane_slice``, ``make synth-unit-rp_bconv_col``, ``make synth-unit-rp_twf_mul``). The full-size builds were not synthesized as whole tops.
     - Synthesis leaves these nets for layout to buffer, and its estimate with that buffering meets the clock in every unit and layout-size build of the results, by as little as 0 to +12 ps on the lane slice and rp_ntt. The fill path of the DMA load engine (fan-out 195, -36,869 ps) and the store buffer address of rp_dma_store are fixed by per-column slot copies, and the constant and seed tables of rp_twf by per-bank port copies. The transform buffer enables are not split: their write side can be registered per column group, but the read enable is combinational and needs an issue one cycle earlier. The unit layouts that ran (K3) meet setup at both corners.
   * - K9
     - Verilator does not finish compiling the lane array of the full-size builds.
     - With the mapped multipliers its C++ is 109 MB (about 1 GB before), but the compile was not run to the end for this release.
   * - K10
     - rp_cmd takes 8 cycles from descriptor to issue (``test_latency`` of ``make test-cmd``), and a conversion command spends up to 11 cycles in set-up before its first micro-operation. Its ct queue holds 256 entries and its lane queue 512 at full size.
     - Commands with few micro-operations cannot keep the expander busy. The row comparisons of the OVERLAP check take a stage of their own, and the products l k and m (m - 1) / 2 of a conversion are built one multiplier bit per cycle. The queues are sized to hold a whole command, a conversion program included.
   * - K11
     - The error streams place each memory error by address, and they mix in no scratchpad ECC errors.
     - ``test_errors.py`` runs four seeds and three keyed seeds on each layout build. Of about 130 commands in each of the first four seeds, 38% retire INVALID, 28% POISONED and 9% MEM_ERROR, and every seed also meets table, descriptor and record errors, HALT, RESUME and a reset with the memories kept. An error beat is armed before its command is queued, so that the model can predict it, and it strikes when that command reaches the memory. ECC injection runs only in ``test_ecc_inject`` and the ECC tests of the conversion and key-switching suites. The streams were not run under Verilator apart from the coverage run of seed 6 on W32 layout.
   * - K12
     - The random-start runs (``make test-rand``, ``make test-vrand``) first failed on the assertion ``low_half_cancels`` of rp_mont in every lane and twiddle multiplier, while the tests' own checks passed.
     - The assertion checked the low half of T + m q on every cycle, also for constants of parameter sets that were never loaded, which a random start leaves as unrelated values. It now holds only for a matching pair q and -q^-1 mod R. After that change ``test_arithmetic`` on W64 layout from a random start passed on the simulator (seed 1) and ``test_registers`` on W32 layout under Verilator (seed 3); the other random-start targets run in ``make test`` and ``make test-seeds``.
   * - K13
     - Back to back, conversion passes still take more than their term cycles on some shapes, and a t/q pass takes 2 (l + 3) k term cycles per block instead of 2 l k. At W64 full the extension of 6 primes to 2 takes 810.5 cycles against 768 and a digit pass 650.5 against 512 (``make perf-bconv-w64``); W32 layout digit passes take 4,864 against 4,096.
     - Two passes are now in flight, with a pass tag on every constant request, and the t/q step runs at its 896 term cycles. The remaining gap is thought to lie in the claim window of the two y buffers (read from the stage counts, not traced); a third y buffer was not tried. The aux term and the two parts of the signed quotient each take a term cycle. ``make perf-bconv-w64`` stopped at its step limit before the inner-product figure with partial sums, and the limit was then raised; it was not rerun.
   * - K14
     - rp_bconv was not synthesized as a whole at W64 full.
     - The run was stopped at 13 GB of memory on the shared machine. One W64 column (``make synth-unit-rp_bconv_col``) meets the clock by +1 ps and the W64 layout-size array (``make synth-bconv-w64_layout``) by +5 ps, both by the synthesis estimate with layout buffering; the bare netlist of the array misses by -2,208 ps on the scratchpad grant net (K8).
   * - K15
     - rp_scale_store.sv (597 lines of logic) stands at the split of about 600 lines, and rp_bconv.sv (609) is just past it. rp_dma_store.sv (563), rp_dma_port.sv (549) and rp_cmd_decode.sv (520) are below it. Lines of logic are counted here as the non-blank lines that are not comments, assertions included.
     - The table walk, the table ring and the seed fetch of rp_twf, the term sequencer of rp_bconv, the operand geometry of rp_cmd_decode and the read and write issue of rp_dma_port are in files of their own, and rp_twf.sv holds 587 lines. The micro-operation table of rp_ew and rp_auto is the module rp_uop_table, and the registered scratchpad request of rp_ew, rp_auto and rp_bconv is rp_spad_req_reg, so rp_ew.sv (495) and rp_auto.sv (487) need no split.
   * - K16
     - Verilator lint of a full-size build needed 6.4 GB and 7 minutes (W32) or 8.8 GB and 9 minutes (W64) before the mapped multipliers. It was not measured again for this release.
     - ``make lint`` runs the two full-size Verilator lints one after the other on a lock (``flock``). The C++ of the exactness configuration fell from 492 MB to 108 MB with the mapped multipliers, so the lint is expected to need less, but the machine never had the 12 GB free that the measurement asks for. Verilator also reports circular combinational logic (UNOPTFLAT) in rp_dma_xor, rp_auto_net, rp_auto_ctl, rp_csr_count and the term count of rp_bconv, which slows its evaluation.
   * - K17
     - The exactness target over 10^5 coefficients per Table 1 set and command was not measured. The runs checked 3,072 coefficients per command, all commands on the N = 2^12, 2^13 and 2^14 sets of both builds, modup and moddown on N = 2^15 of both builds, modup, moddown and tqscale on the W64 N = 2^16 set, and modup and moddown (2,048) on the W32 one. tqscale on N = 2^15 and on the W32 N = 2^16 set, and rescale on the W64 N = 2^15 and 2^16 sets, did not run. None of these coefficients was wrong. The runs and their targets are listed in section `Exactness results`_.
     - The full measurement needs about 55 million cycles, and the simulator and Verilator both ran the exactness configurations at 60 to 290 cycles per second on a shared machine, about 40 hours with four runs at a time. ``make test-vexact`` runs it in full.
   * - K18
     - On W32 layout the key generator supplies the regenerated half at exactly the 64 bytes per cycle of the target, with no margin. ``test_rate_worst_primes`` passes on all four builds (64.0 and 64.0 on W32 layout, ``make test-prng-w32_layout``), but a probe over seeds 20 to 31 at both worst primes gave 63.75, 63.8 and 63.9 in 3 of 24 runs.
     - Each W32 core stream now has a second chunk buffer, so a finished chunk no longer keeps its stream idle. A W32 layout row holds 64 bytes and the writer puts at most one row into the scratchpad per cycle, so one idle cycle misses the target; the probe's gaps were 6 to 11 idle cycles at stream start. Starting the head chunk before it is complete would shorten them; not built. The probe is not part of the suite.
   * - K19
     - Closed. A key-record read waited up to 199 cycles behind table reads and a key stream.
     - Each read client of the key port has a reserved share of the 32 reads (doc/interface.rst, Key port reads). A record read now waits at most 3 cycles in ``test_stream_clients`` and 15 in ``test_records_mid_stream`` (``make test-dma``). While a record read waits, its reserve rises to 24, and table reads then waited up to 382 cycles in the unit test; a record read beside a running stream at the top level was not measured.
   * - K20
     - A limb-wise command on another set that arrives after a ksw or auto has finished its set-up still waits until the whole key-switching program has been emitted; that case was not measured.
     - Loads and stores have a walker of their own, and a limb-wise command may pass a key switch that is reading its key record. A load, an ntt and an add on another set queued behind a ksw, an auto and a modup reach their unit within 13 cycles and start within 14 cycles on both layout builds (``make test-ksw-<build>-test_sets_behind_ksw`` and the auto and modup tests); before the change the load waited 275 cycles. The new tests read the lane handshake inside rp_cmd and assume that command n runs in context n mod 8.
   * - K21
     - The ksw target is met by 1,008 cycles with a window that holds the whole key (18,960 against 19,968, ``make perf-ksw-w64``). The w = 9 run and the shapes of design review KS1 and KS2 (w = g', g < d) were not timed for this release.
     - Two constant slots per context fetch each digit's ModUp constants while the previous digit runs, and two conversion passes are in flight. The w = 9 run did not fit in the time left on the shared machine.
   * - K22
     - The bare synthesized netlist of rp_auto misses the clock on the registers that drive the pins of one row buffer slice of 23 macros. The worst is the fill count copy of a slice, at -1,047 ps at W64 full (``make synth-auto-w64``), -1,052 ps at W32 full (``make synth-auto-w32``) and -924 ps at W64 layout (``make synth-auto-w64_layout``), where the path from the grant input (``spad_rsp_i``) to a read address pin follows at -744 ps. The estimates with layout buffering meet the clock by +115, +133 and +191 ps.
     - The read side is restructured, so the grant no longer reaches the read-address pins of every macro (184 at full size) through one select (-20,957 ps at W64 full, -21,286 ps at W32 full and -1,942 ps at W64 layout before). Each slice of up to 8 banks keeps its own copies of the read pointer, of the entry of the pending write and of a pending-write flag, so the grant selects between two registered addresses in each slice, and the read enable is registered a cycle ahead. The buffer is therefore read in more cycles than before (not measured). The write side was sliced in the same way against the fill count path (-34 ns). The layout runs of rp_auto (K3) were made before both changes. The cycles per limb are unchanged (``make perf-auto-w64``).
   * - K23
     - The proof of the scoreboard assumes that a waiting candidate's footprint stays the same for one cycle before it issues, because rp_cmd_sb registers its conflict comparison. rp_cmd_decode recomputes the footprint every cycle while a candidate waits. Without the assumption a depth-8 bounded check finds an issue whose footprint changed in the issue cycle.
     - Whether the decoder can change a footprint in that window while a conflicting context is busy was not proved; by reasoning a basis change settles long before the basis context frees. The assertions ``issue_in_order`` and ``parents_exact`` check it in simulation and held in ``make test-cmd`` and the top-level runs.
   * - K24
     - Coverage misses its target in three units and leaves cover points unhit. The final CI run of this release measured 95.7% of lines and 97.5% of branches in total, with rp_ntt at 85.1% of lines, rp_bconv at 88.7% and the packages at 81.3%; every other unit is above 90% of both. Six points of the test plan (sub in the evaluation domain on W32, status ECC_ERROR, the guard band of rescale, an ECC error before the key stream, backpressure on ct B and csr AR) and 39 of the 45 bound FIFO, queue and credit points are unhit; an SLVERR in the digit table of a ksw was hit in one of the two CI runs only. The status ECC_ERROR is probably sampled from the model's prediction, which the ECC tests patch afterwards, rather than from the block's record (not checked).
     - The misses are listed in ``dv/coverage/known_misses.txt`` with what each missed line is, and are reported without failing, as known failures are. The missed lines are package function bodies and one limb-grouping branch of rp_ntt_sched; whether the functions run only during elaboration, which would make them exclusions, was not checked. No test was written for the unhit points. The W64 layout coverage share is outside CI (``make coverage-w64``) because its model did not finish compiling within the step limit on the loaded machine.
   * - K25
     - Closed. Data corruption in the keyed error stream of seed 6 with backpressure: the store after ``ksw h22 h37 key=0x40000000 dnum=3 g=1 w=2 scratch=h42@640`` (#68) wrote a wrong word, and the assertion ``twiddle_read_address`` of rp_ntt_core fired. The same happened on the previous release.
     - The build pointer of rp_twf stayed at the last table built while the chain stepped past skipped transforms, so after 16 or more skipped entries it fell a whole queue behind, and the core took the next real limb's table as built and read stale twiddles. An idle bulk now reports the chain's entry, and the assertion ``build_within_queue`` bounds the pointer. ``test_errors_skips_before_ksw`` (24 skipped transforms before a ksw, ``make test-err-w64_layout-test_errors_skips_before_ksw``, in CI) fails without the fix and passes with it, and seed 6 passes on both layout builds.
   * - K26
     - CI takes longer than the half hour it aims at: the final ``.ci/run`` from a fresh clone with an empty home folder took 42 minutes 15 seconds on the 8-core machine (52 minutes 12 seconds for the first, with other runs beside it).
     - Coverage runs under Verilator cost about 2.4 times the simulator's CPU time on this design, so moving runs to coverage did not shorten CI, and the mutant table grew to 68 rows.
   * - K27
     - rp_cmd_fifo can show empty for one cycle while it holds words: a word pushed while a RAM read is in flight goes to the RAM.
     - A loss of throughput in every command queue and the fetch buffer, not of data; proved as a one-cycle gap at most (``make formal-cmd_fifo``).
   * - K28
     - rp_dma_rowbuf, rp_bconv_col and rp_cmd_ksw_uop have clock or reset inputs that only their assertions use.
     - Their assertions need a clock and a reset for their bookkeeping. Moving them into bound checker modules would remove the ports; not done.
   * - K29
     - Mutant M62 (rp_mont, ``>=`` to ``>`` in the block placement) survives and is waived. Its equivalence proof did not finish in 900 s.
     - By reasoning it places the blocks of one weight two rows higher, inside the row count and apart from every block they overlap, so the sum is unchanged. With M43 the table holds two waived rows, the most it may.
   * - K30
     - The architecture changes of this release had no review round of their own: two conversion passes in flight with two constant slots per context, the separate walker of loads and stores with the passing rule behind a key switch, the shared key-stream walk and the read shares of the key port.
     - Their tests are listed in the verification document; no reviewer worked cases through the new plan.
   * - K31
     - The full-size builds were not synthesized as whole tops, ``make synth-units-all`` was not rerun for this release, and rp_bconv at W64 full (stopped at 13 GB before, K14) was not tried again.
     - The layout-size W64 top alone took 8.6 GB and 42 minutes in synthesis, and the shared machine never had the 14 GB free that a full-size top was to be tried with. The units changed in this release were synthesized on their own (section Synthesis results).
   * - K32
     - Random-start runs on the coverage model of W32 layout fail: assertions of rp_ntt_core, rp_scale_store, rp_bconv_col, rp_prng, rp_twf_const and the RAM wrapper fire at time 0, before the testbench drives the reset, although each test passes its own checks.
     - The random-start cases of CI run on the simulator, where they pass, and the Verilator random-start runs stay in ``make test-vrand``, which was not run for this release. The cause of the time-0 sampling in the coverage model was not found.
