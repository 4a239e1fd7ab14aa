.. measured results, included by verification.rst

The measured figures are given in the following table, each with the make target that measured it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - Busy butterfly slots, ntt then intt, 8 limbs, N = 2^12, W64 full
     - at least 0.90
     - 0.950
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=12``
   * - Busy butterfly slots, N = 2^14, W64 full
     - at least 0.90
     - 0.975
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=14``
   * - Busy butterfly slots, N = 2^10, W64 full
     - reported
     - 0.534 before the intt was issued behind the ntt, not measured since
     - ``make perf``
   * - Busy butterfly slots, N = 2^16, W64 full, and W32 full
     - reported
     - not measured (K4)
     - ``make perf``
   * - Busy butterfly slots of the transform engine alone (behavioural lanes), 8 limbs, N = 2^10, 2^12, 2^14, 2^16
     - at least 0.90 at 2^12 and 2^14
     - W64 full: 0.620, 0.950, 0.975, 0.987; W32 full: 0.409, 0.923, 0.973, 0.985
     - ``make perf-ntt-0``, ``make perf-ntt-1``
   * - Busy butterfly slots, layout builds, N = 2^10, 2^11, 2^12
     - reported
     - W64: 0.944, 0.958, 0.970; W32: 0.962, 0.974, 0.981
     - ``make test-top-w64_layout-test_busy_slots``, ``make test-top-w32_layout-test_busy_slots``
   * - PERF_BFLY against the butterfly cycles the transforms need
     - equal
     - equal in every run
     - the busy-slot targets above
   * - DMA rate, 200 and 500 cycles of latency
     - one beat per cycle
     - loads 1.000 and 0.984, stores 1.000 and 0.982
     - ``make test-dma``
   * - Top-level load rate, 200 and 500 cycles of latency
     - reported
     - about 0.90 and 0.79 (K5)
     - ``make test-top-w64_layout-test_dma_rate``
   * - Start of a command on another resident set, different units
     - within 64 cycles
     - 6 cycles
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - Gap on a shared unit, retire(B) - retire(A) - d(B)
     - at most 64 cycles
     - below 0
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - Descriptor to issue, scoreboard clear
     - under 16 cycles
     - 7 cycles
     - ``make test-cmd``
   * - Element-wise add over 128 rows, W64 layout
     - scratchpad bound
     - 412 cycles for 384 scratchpad accesses
     - ``make test-ew``
   * - ksw at N = 2^12, 6 Q, 2 P, dnum 3, 200 cycles of latency
     - 1.3 x NTT bound
     - not built (K2)
     - none
   * - Exactness over 10^5 coefficients per parameter set
     - exact outside the guard band
     - not built (K2)
     - none

Synthesis was run per module at the ASAP7 slow corner against the 2,778 ps clock with ``syn/rp_clock.sdc``.
The whole design was not synthesized for this release. The module results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst slack
     - Note
     - Make target
   * - rp_lane_slice, W64
     - +355 ps
     - one lane, about 5,580 flops
     - ``make synth-unit-rp_lane_slice``
   * - rp_csr, W64 full
     - +380 ps
     - with the RAM macro libraries
     - ``make synth-unit-rp_csr``
   * - rp_cmd, W64 full
     - see K8
     -  
     - ``make synth-unit-rp_cmd``
   * - rp_ecc_dec
     - +83 ps
     -  
     - ``make synth-unit-rp_ecc_dec``
   * - rp_spad at W64 layout (rp_spad_syn)
     - -3,975 ps
     - unbuffered nets to the RAM macro pins (K8)
     - ``make synth-unit-rp_spad_syn``
   * - rp_lane_slice W32, rp_lane, rp_ew, rp_dma_port, rp_twf_mul (W64, W32), rp_ntt_perm
     - +375, +157, +183, +36 (estimate), +320, +220, +78 ps
     - synthesized with wrappers outside the tree; not reproducible from make yet
     - none
