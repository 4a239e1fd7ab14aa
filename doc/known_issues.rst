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
     - rp_bconv, rp_scale, rp_auto and rp_prng are not built. The ksw time target and the exactness target over 10^5 coefficients are therefore not measured, and the invalid reasons DNUM and WINDOW are never raised.
   * - K3
     - Coverage, formal proofs, place and route, equivalence and the gate-level test are not run.
     - These steps join once every unit runs at the top level; none of them was run for this release.
   * - K4
     - Only part of the top-level suite runs on the full-size builds (registers on both, busy slots at 2^12 on W64).
     - The full-size builds simulate at 40 to 85 cycles per second. The full measurements are ``make perf``, outside CI; busy slots at 2^16 and on W32 full were not measured.
   * - K5
     - The top-level load rate is about 0.90 beats per cycle at 200 cycles of latency and 0.79 at 500 (layout builds).
     - The DMA alone sustains 0.98 or more (``make test-dma``); the top-level figure includes the per-limb issue of load micro-operations and was not analysed further.
   * - K6
     - The RAM macros hold read data for one cycle only; the behavioural RAM model holds it until the next read.
     - rp_csr, rp_ew and rp_ew's test with the macro models account for it. The transform engine, the DMA and rp_cmd were not run with the macro models, so a dependence on held data there is not excluded.
   * - K7
     - A created destination that overlaps its own source at a row offset gives undefined results in rp_ew.
     - The scoreboard orders different commands only. Within one element-wise command the overlap is neither rejected nor specified.
   * - K8
     - The synthesized netlists of rp_spad and rp_dma fail static timing on the RAM macro control pins (-3,975 ps on rp_spad at W64 layout). The transform engine was synthesized only in parts (rp_twf_mul, rp_ntt_perm), and the whole design was not synthesized.
     - Synthesis leaves the nets to the macro pins unbuffered for layout to buffer, and its own estimate with layout buffering meets the clock. Not confirmed by place and route. The address adders of rp_ntt may still be ripple adders.
   * - K9
     - Verilator does not finish compiling the lane array of the   T full-size builds.
     - he generated C++ is about 1 GB. The same RTL runs in Verilator at the layout sizes.
   * - K10
     - rp_cmd issues one command per 6 cycles, and its lane and DMA queues hold 256 entries at full size.
     - Commands with few micro-operations cannot keep the expander busy; the queues were sized to hold a whole command.
   * - K11
     - Random command streams produce few errors (about 5% INVALID and up to 10% POISONED) and memory errors come only from address ranges.
     - The generator draws from all opcodes; error-heavy streams with interleaved bursts are not written yet.
   * - K12
     - No test starts from a random initial state, and the top-level testbench runs under Verilator only by hand (``python3 tools/rp_sim.py --sim verilator``), not in CI.
     - Both were left for the landing that adds coverage; the layout-size top level was seen to pass ``test_registers`` and ``test_arithmetic`` under Verilator.
