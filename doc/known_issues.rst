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
     - ksw, auto, rescale, tqscale, modup and moddown retire UNSUPPORTED.
     - rp_bconv, rp_scale, rp_auto and rp_prng are not built. The ksw time target is therefore not measured, and the invalid reasons DNUM and WINDOW are never raised. On the integrated design with rp_bconv and rp_scale, the exactness runs (K13) retire modup, moddown, rescale and tqscale OK.
   * - K3
     - Coverage, formal proofs, place and route, equivalence and the gate-level test are not run.
     - These steps join once every unit runs at the top level; none of them was run for this release.
   * - K4
     - Only part of the top-level suite runs on the full-size builds (registers on both, busy slots at 2^12 and the DMA rate on W64).
     - The full-size builds simulate at 40 to 85 cycles per second. The full measurements are ``make perf``, outside CI; busy slots at 2^16 were not measured, and on W32 full they were measured at 2^12 and 2^14 only.
   * - K5
     - The target is one beat per cycle. At 500 cycles of latency, back-to-back loads on ``ct`` reach 0.984 to 0.987 beats per cycle and stores 0.974 (by PERF_DMA_CT_BUSY) to 0.980 (at the port). ``test_dma_rate`` checks each figure against 0.98, so the store figure fails and the test is a known failure. At 200 cycles both are 0.998 or more.
     - A port keeps at most 32 write bursts outstanding, which carry 512 beats around a credit loop of 517 cycles at 500 cycles of latency. The completion record of each store is a burst of its own and holds one of the credits for a whole loop, so every store of 1,024 beats gives up about 16 beat cycles. With the write limit raised to 34 bursts the same stream reached 0.998 in simulation (not shipped, because the limit of 32 is part of the interface). Measured from the first to the last beat the rate is 0.980, because the first 32 bursts need no returned credit. Loads reach 0.984. The key port carries only parameter-set tables at the top level, which are limited by their 64-beat buffer and their consumer of one word per cycle rather than by the port (reasoned, not traced), so its image rate is measured by ``make test-dma`` alone.
   * - K6
     - The RAM macros hold read data for one cycle only. The full-size top level was simulated neither with the macro models nor with the behavioural model described here.
     - The behavioural RAM model now does the same. After the cycle of valid read data it drives X (a random word under Verilator) until the next read, so every test checks for the dependence. Three were found and fixed. rp_dma_load lost a row that stalled before its scratchpad write, which failed ``test_arithmetic`` on W32 layout with the macro models, and now keeps the row in a hold register. rp_cmd_decode used the handle metadata of a waiting command after its only read, which the new model caught in ``test-cmd`` and at the top level. rp_cmd_retire used a record in COMPOSE after its read cycle, which was found by reading the code. Both now read again while the data is in use. That table and those records are flip-flops in the netlist, so only the DMA fault affected the netlist. Every unit test, and ``test_arithmetic`` and ``test_load_store_roundtrip`` on both layout builds, pass with the new model and with the macro models (the make targets ending in ``-macros``). ``test_busy_slots`` on both layout builds passes with the new model, with the busy-slot figures unchanged.
   * - K7
     - A created destination that overlaps its own source at a row offset gives undefined results in rp_ew.
     - The scoreboard orders different commands only. Within one element-wise command the overlap is neither rejected nor specified.
   * - K8
     - Static timing of the bare synthesized netlists misses the clock on high-fanout nets, above all those to the RAM macro pins (-3,975 ps on rp_spad at W64 layout, about -167 ns on the twiddle table read address of rp_ntt at W64 full, which reaches more than a thousand macros). In the W32 lane array the stage 3 modular sum select, which drives 32 result bits, misses by 559 ps. The whole design was not synthesized.
     - Synthesis leaves these nets unbuffered for layout, and its own estimate with that buffering meets the clock in every full-size unit of the results, by as little as +2 ps on rp_ntt at W64 full. Not confirmed by place and route. The address adders of rp_ntt were synthesized at full size and meet the clock; the worst paths of rp_ntt lie in the twiddle multiplier pool (W64) and the mover's queue output (W32).
   * - K9
     - Verilator does not finish compiling the lane array of the full-size builds.
     - The generated C++ is about 1 GB. The same RTL runs in Verilator at the layout sizes.
   * - K10
     - rp_cmd issues one command per 6 cycles, and its lane and DMA queues hold 256 entries at full size.
     - Commands with few micro-operations cannot keep the expander busy; the queues were sized to hold a whole command.
   * - K11
     - The error streams place each memory error by address, and they mix in no scratchpad ECC errors. DNUM and WINDOW are never drawn.
     - ``test_errors.py`` runs four seeds on each layout build. Of about 130 commands per seed, 38% retire INVALID, 28% POISONED and 9% MEM_ERROR, and every seed also meets table, descriptor and record errors, HALT, RESUME and a reset with the memories kept. An error beat is armed before its command is queued, so that the model can predict it, and it strikes when that command reaches the memory. ECC injection runs only in ``test_ecc_inject``, and DNUM and WINDOW wait for the key-switching units (K2). The streams were not run under Verilator.
   * - K12
     - The random-start runs (``make test-rand``, ``make test-vrand``) first failed on the assertion ``low_half_cancels`` of rp_mont in every lane and twiddle multiplier, while the tests' own checks passed.
     - The assertion checked the low half of T + m q on every cycle, also for constants of parameter sets that were never loaded, which a random start leaves as unrelated values. It now holds only for a matching pair q and -q^-1 mod R. After that change ``test_arithmetic`` on W64 layout from a random start passed on the simulator (seed 1) and ``test_registers`` on W32 layout under Verilator (seed 3); the other random-start targets run in ``make test``.
   * - K13
     - The exactness target over 10^5 coefficients per Table 1 set and command was not measured. The runs checked 3,072 coefficients per command, all commands on the N = 2^12, 2^13 and 2^14 sets of both builds, modup and moddown on N = 2^15 of both builds, modup, moddown and tqscale on the W64 N = 2^16 set, and modup and moddown (2,048) on the W32 one. tqscale on N = 2^15 and on the W32 N = 2^16 set, and rescale on the W64 N = 2^15 and 2^16 sets, did not run. None of these coefficients was wrong. The runs and their targets are listed in section `Exactness results`_.
     - The full measurement needs about 55 million cycles, and the simulator and Verilator both ran the exactness configurations at 60 to 290 cycles per second on a shared machine, about 40 hours with four runs at a time. ``make test-vexact`` runs it in full.
