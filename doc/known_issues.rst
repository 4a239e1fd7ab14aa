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
     - Coverage, formal proofs, place and route, equivalence and the gate-level test are not run.
     - These steps join once every unit runs at the top level; none of them was run for this release.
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
     - Static timing of the bare synthesized netlists misses the clock on high-fanout nets, above all those to the RAM macro pins. The worst are a net of fan-out 195 in the DMA load path (``fill_beat_q`` to ``err_q``, -36,869 ps in the W64 layout-size build), the store buffer address of rp_dma_store (-19,782 ps), the enables of the local transform buffers of rp_ntt (180 macro pins each, -24,782 ps on rp_ntt at W64 full), the address of the constant and seed tables in rp_twf_const (144 pins), the write enable of the scratchpad macros (-694 ps at W64 layout) and, in the lane arrays, the stage 6 operand select of the second product (-270 ps W64, -539 ps W32) and the stage 11 final select (-113 ps, -508 ps), on nets of fan-out 22 to 43. The full-size builds were not synthesized as whole tops.
     - Synthesis leaves these nets unbuffered for layout, and its own estimate with that buffering meets the clock in every unit and layout-size build of the results, by as little as +2 ps on rp_spad at W64 layout and +4 ps on the W32 lane array. Not confirmed by place and route. The twiddle table is split into slices of 256 bits with their own address and enable registers (36 macro pins per address net), which removed the miss of about -167 ns that its shared address had at W64 full. The transform buffer enables and the constant tables have not been split yet.
   * - K9
     - Verilator does not finish compiling the lane array of the full-size builds.
     - The generated C++ is about 1 GB. The same RTL runs in Verilator at the layout sizes.
   * - K10
     - rp_cmd takes 8 cycles from descriptor to issue (``test_latency`` of ``make test-cmd``), and a conversion command spends up to 11 cycles in set-up before its first micro-operation. Its ct queue holds 256 entries and its lane queue 512 at full size.
     - Commands with few micro-operations cannot keep the expander busy. The row comparisons of the OVERLAP check take a stage of their own, and the products l k and m (m - 1) / 2 of a conversion are built one multiplier bit per cycle. The queues are sized to hold a whole command, a conversion program included.
   * - K11
     - The error streams place each memory error by address, and they mix in no scratchpad ECC errors. Only the keyed seeds (``test_errors_seed5_keyed`` to ``test_errors_seed7_keyed_latency``) draw ksw and auto as specified, with DNUM, WINDOW, LEVEL and AUTO_K failures and read errors in the key record, digit blocks and streamed half, and they fail until the key-switching units are built (K2).
     - ``test_errors.py`` runs four seeds and three keyed seeds on each layout build. Of about 130 commands in each of the first four seeds, 38% retire INVALID, 28% POISONED and 9% MEM_ERROR, and every seed also meets table, descriptor and record errors, HALT, RESUME and a reset with the memories kept. An error beat is armed before its command is queued, so that the model can predict it, and it strikes when that command reaches the memory. ECC injection runs only in ``test_ecc_inject``. The first four seeds draw as before and expect ksw and auto to retire UNSUPPORTED as built. The streams were not run under Verilator.
   * - K12
     - The random-start runs (``make test-rand``, ``make test-vrand``) first failed on the assertion ``low_half_cancels`` of rp_mont in every lane and twiddle multiplier, while the tests' own checks passed.
     - The assertion checked the low half of T + m q on every cycle, also for constants of parameter sets that were never loaded, which a random start leaves as unrelated values. It now holds only for a matching pair q and -q^-1 mod R. After that change ``test_arithmetic`` on W64 layout from a random start passed on the simulator (seed 1) and ``test_registers`` on W32 layout under Verilator (seed 3); the other random-start targets run in ``make test`` and ``make test-seeds``.
   * - K13
     - rp_scale keeps one conversion pass in flight, so consecutive passes are separated by the drain time of rp_bconv, and a t/q pass takes 2 (l + 3) k term cycles per block instead of 2 l k.
     - The constant answers carry no pass tag, so the front end offers the next pass only after the done of the previous one. The aux term and the two parts of the signed quotient each take a term cycle. The cycles per pass are listed in the results (``make perf-bconv-w64``).
   * - K14
     - rp_bconv was not synthesized as a whole at W64 full.
     - The run was stopped at 13 GB of memory on the shared machine. One W64 column (``make synth-unit-rp_bconv_col``) meets the clock by +1 ps and the W64 layout-size array (``make synth-bconv-w64_layout``) by +5 ps, both by the synthesis estimate with layout buffering; the bare netlist of the array misses by -2,208 ps on the scratchpad grant net (K8).
   * - K15
     - rp_bconv.sv (about 675 lines of logic), rp_twf.sv (766 lines), rp_cmd_decode.sv (683 lines of logic) and rp_auto.sv (630 lines with its assertions) exceed the split at about 600 lines of logic.
     - The term sequencer of rp_bconv and the table walk of rp_twf can move to files of their own; not done in this release.
   * - K16
     - Verilator lint of a full-size build needs 6.4 GB and 7 minutes (W32) or 8.8 GB and 9 minutes (W64) since the conversion array joined, measured alone on an idle machine. In a CI run on the shared machine, with other runs beside it, the W64 full lint was stopped by the out-of-memory killer.
     - ``make lint`` runs the two full-size Verilator lints one after the other on a lock (``flock``), so ``make -j`` keeps at most one of them in memory. The likely cause is the size of the conversion column as Verilator elaborates it; the column has not been restructured.
   * - K17
     - The exactness target over 10^5 coefficients per Table 1 set and command was not measured. The runs checked 3,072 coefficients per command, all commands on the N = 2^12, 2^13 and 2^14 sets of both builds, modup and moddown on N = 2^15 of both builds, modup, moddown and tqscale on the W64 N = 2^16 set, and modup and moddown (2,048) on the W32 one. tqscale on N = 2^15 and on the W32 N = 2^16 set, and rescale on the W64 N = 2^15 and 2^16 sets, did not run. None of these coefficients was wrong. The runs and their targets are listed in section `Exactness results`_.
     - The full measurement needs about 55 million cycles, and the simulator and Verilator both ran the exactness configurations at 60 to 290 cycles per second on a shared machine, about 40 hours with four runs at a time. ``make test-vexact`` runs it in full.
   * - K18
     - The key generator reaches 56.8 and 57.1 accepted bytes per cycle at the 20-bit and 31-bit worst primes of the W32 layout-size build, below the target of 64 (``make test-prng-w32_layout``, ``test_rate_worst_primes``).
     - A W32 layout row holds 64 bytes and the writer puts at most one row into the scratchpad per cycle, so the target needs every cycle to carry a row. The writer takes chunks in order, and a sampler that has finished its chunk keeps it until the chunk reaches the head, so its core stream stays idle meanwhile. A second chunk buffer per stream, or a writer that starts on the head chunk before it is complete, would shorten that wait; neither is built.
   * - K19
     - A key-record read on the key port can wait up to 199 cycles for the port in ``test_stream_clients`` of ``make test-dma``, which expects at most 64 and fails. The test puts 24 table reads of 16 beats beside the record reads, at 50 to 300 cycles of latency, first alone and then beside a key stream.
     - The load engine and the two read clients share the 32 reads of the port. The load engine leaves 2 of them to the clients, so a key stream alone no longer holds a record read for a memory latency, but table reads can still take every read the stream leaves, and a record read then waits for one to return. A per-client reserve was not built.
   * - K20
     - A command that follows a ksw or auto on units of its own (a load on another set) starts only after the key switch has read its key record and emitted its program, about 210 cycles at 200 cycles of latency, so the 64-cycle rule for commands on different resident sets does not hold behind a key switch (design review KS3). Not measured at the top level.
     - The key-switching sequencer holds the expander from the record read to its last micro-operation. A second emitter for commands that use none of the key-switching units (key port, key generator, lanes, conversion array, table reader, automorphism unit) would remove the wait; not built.
   * - K21
     - The ksw target is met by 29 cycles with a window that holds the whole key (19,939 against 19,968) and by 132 cycles with w = 9 (19,836), both with g = d (``make perf-ksw-w64``). By the review's estimate w = g' or g < d take longer (design review KS1, KS2); those shapes were not timed.
     - The lanes are busy for 16,512 of the 19,939 cycles. The rest is the key-record read and the first inverse transforms before the lanes have raised limbs to transform, the wait for the third digit's ModUp, the hand-overs between the transform engine and the element-wise sequencer, and the fused steps at the end. Two constant slots per context would start each digit's ModUp about 200 cycles earlier; not built.
   * - K22
     - The bare synthesized netlist of rp_auto misses the clock by about 34 ns at both full sizes, on the path from its buffer fill count (``fill_q``) to the buffer bookkeeping (``buf_meta_q``), which the bare netlist leaves unbuffered, and that of rp_prng at W64 full by 62 ps on the scratchpad grant input of its writer (``make synth-auto-w64``, ``make synth-auto-w32``, ``make synth-prng-w64``). The estimates with layout buffering meet the clock by +124, +138 and +143 ps.
     - The same kind of unbuffered high-fanout and port nets as K8. The abort input of rp_prng, which first missed the clock by 739 ps in the same way, is now taken from a register.
