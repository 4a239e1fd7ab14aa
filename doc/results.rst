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
     - 0.618
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=10``
   * - Busy butterfly slots, ntt then intt, 8 limbs, N = 2^12 and 2^14, W32 full
     - at least 0.90
     - 0.921 and 0.973
     - ``make test-top-w32-test_busy_slots BUSY_LOG_N=12,14``
   * - Busy butterfly slots, N = 2^16, W64 full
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
   * - DMA rate alone, ct and key ports, 8,192 beats, 200 and 500 cycles of latency
     - at least 0.98
     - loads 1.000 and 0.984, stores 1.000 and 0.989, equal on both ports
     - ``make test-dma``
   * - Top-level ct rate, four loads back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 1.000 and 0.987 on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate, four stores back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 0.999 and 0.980 on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate by PERF_DMA_CT_BUSY, four against two handles, 200 and 500 cycles of latency
     - at least 0.98
     - loads 0.999 and 0.984, stores 0.998 and 0.974 (missed, K5), on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rates as above, W64 full
     - at least 0.98
     - loads 1.000 and 0.987, stores 0.999 and 0.980 at the port; by PERF_DMA_CT_BUSY loads 0.999 and 0.984, stores 0.998 and 0.974 (missed, K5)
     - ``make test-top-w64-test_dma_rate``
   * - Top-level key rate, parameter-set table of basis (512 beats), 200 and 500 cycles of latency
     - reported
     - 0.135 and 0.107
     - ``make test-top-w64_layout-test_dma_rate``
   * - Start of a command on another resident set, different units
     - within 64 cycles
     - 6 cycles
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - Gap on a shared unit, retire(B) - retire(A) - d(B)
     - at most 64 cycles
     - below 0
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - modup on two resident sets, gap on the shared conversion unit, retire(B) - retire(A) - d(B)
     - at most 64 cycles
     - -291 cycles on both layout builds
     - ``make test-scale-w64_layout-test_scale_sets_64_cycles``, ``make test-scale-w32_layout-test_scale_sets_64_cycles``
   * - modup beside an ntt on another set, start gap
     - within 64 cycles
     - 7 cycles on both layout builds
     - ``make test-scale-w64_layout-test_scale_sets_64_cycles``, ``make test-scale-w32_layout-test_scale_sets_64_cycles``
   * - Two modups back to back on different contexts with their own conversion tables, N = 2^10, level 2 then level 1 or a second set
     - reported
     - the second issues 7 cycles after the first and before it retires, in both domains on both layout builds
     - ``make test-scale-w64_layout-test_modup_two_tables``, ``make test-scale-w32_layout-test_modup_two_tables``
   * - modup, basis of another set, modup on a third set, N = 2^10, level 2, retire(second modup) - retire(basis)
     - reported
     - W64 layout 1,400 cycles (coefficient domain) and 2,378 (evaluation domain); W32 layout 1,531 and 3,151. The basis took 8,485 to 8,489 cycles from start to retire, and the first modup 1,411 to 1,542 (coefficient domain) and 4,731 to 4,909 (evaluation domain)
     - ``make test-scale-w64_layout-test_basis_between_conversions``, ``make test-scale-w32_layout-test_basis_between_conversions``
   * - Descriptor to issue, scoreboard clear
     - under 16 cycles
     - 7 cycles
     - ``make test-cmd``
   * - Element-wise add over 128 rows, W64 layout
     - scratchpad bound
     - 409 cycles for 384 scratchpad accesses
     - ``make test-ew``
   * - Element-wise copy over 256 rows, W64 layout
     - scratchpad bound
     - 545 cycles for 512 scratchpad accesses
     - ``make test-ew``
   * - ksw at N = 2^12, 6 Q, 2 P, dnum 3, 200 cycles of latency
     - 1.3 x NTT bound
     - not built (K2)
     - none
   * - Exactness over 10^5 coefficients per parameter set
     - exact outside the guard band
     - not measured
     - ``make test-exact``
   * - Exactness over 3,072 coefficients per command, Table 1 set of N = 2^12, W64 and W32 exactness configurations
     - exact outside the guard band
     - exact, 0 wrong outside the band, 8 to 10 inside it (modup, moddown, tqscale), 0 for rescale
     - ``make test-exact-ci``

Synthesis was run per module at the ASAP7 slow corner against the 2,778 ps clock with ``syn/rp_clock.sdc``.
The whole design was not synthesized for this release. A module with type parameters is synthesized through
its wrapper in ``syn/wrappers``, and ``make synth-units`` runs the rows of rp_lane, rp_ntt, rp_twf, rp_ew
and rp_lane_ctrl. The synthesized
netlist leaves high-fanout nets, the RAM macro pins among them, for layout to buffer. The worst slack given
is therefore the synthesis estimate of the layout, with those buffers, wires and the clock tree. Static
timing of the bare netlist misses the clock on these nets only (K8). Synthesis trades spare time for area,
so slacks of a few picoseconds are normal and do not mark a critical design. The area includes the RAM
macros. The module results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst slack
     - Note
     - Make target
   * - rp_lane, W64 full, all 64 lanes
     - +37 ps
     - 4,895,867 cells, 359,010 flops, 575,931 um^2 (12 RAM macros 3,302 um^2); bare netlist +87 ps
     - ``make synth-lane-w64``
   * - rp_lane, W32 full, all 128 lanes
     - +11 ps
     - 2,844,470 cells, 337,252 flops, 352,917 um^2; bare netlist -559 ps on the stage 3 result select, a net of fanout 32 (K8)
     - ``make synth-lane-w32``
   * - rp_ntt with rp_twf, movers and permutation, W64 full
     - +2 ps
     - 1,164,086 cells, 111,212 flops, 486,844 um^2 (1,544 RAM macros 355,491 um^2)
     - ``make synth-ntt-w64``
   * - rp_ntt with rp_twf, movers and permutation, W32 full
     - +13 ps
     - 1,174,411 cells, 132,721 flops, 347,093 um^2 (1,024 RAM macros 212,394 um^2)
     - ``make synth-ntt-w32``
   * - rp_twf, W64 full, 16 pool multipliers
     - +8 ps
     - 705,899 cells, 45,477 flops, 406,943 um^2 (1,184 RAM macros 325,823 um^2)
     - ``make synth-twf-w64``
   * - rp_twf, W32 full, 64 pool multipliers
     - +26 ps
     - 706,115 cells, 66,986 flops, 266,354 um^2 (664 RAM macros 182,725 um^2)
     - ``make synth-twf-w32``
   * - rp_ew, W64 full
     - +31 ps
     - 35,271 cells, 1,364 flops, 62,711 um^2 (720 RAM macros 59,337 um^2), 16 result rows; the worst path is the source overlap check of an incoming micro-operation
     - ``make synth-ew-w64``
   * - rp_ew, W32 full
     - +78 ps
     - 34,858 cells, 1,204 flops, 62,641 um^2
     - ``make synth-ew-w32``
   * - rp_lane_ctrl, W64 full and W32 full
     - +52 ps
     - 17,913 cells, 342 flops, 2,106 um^2, with the constant lookup; the worst path is the lane request passing through
     - ``make synth-lane_ctrl-w64``, ``make synth-lane_ctrl-w32``
   * - rp_scale, W64 full
     - +16 ps
     - 19,573 cells, 512 flops, 107,438 um^2 (384 RAM macros 105,672 um^2); the worst path is the matrix RAM row select to the constant output
     - ``make synth-scale-w64``
   * - rp_scale, W64 layout
     - +677 ps
     - 2,791 cells, 478 flops, 10,249 um^2 (36 RAM macros 9,907 um^2)
     - ``make synth-scale-w64_layout``
   * - rp_dma_port, W64 full
     - +23 ps
     - 271,564 cells, 25,480 flops, 57,517 um^2
     - ``make synth-dma_port-w64``
   * - rp_dma at W64 layout
     - +50 ps
     - 119,875 cells, 23,580 flops, 78,070 um^2; the address increments are built as 16-bit carry-select groups
     - ``make synth-dma-w64_layout``
   * - rp_lane_slice, W64
     - +355 ps
     - one lane, about 5,580 flops
     - ``make synth-unit-rp_lane_slice``
   * - rp_csr, W64 full
     - +380 ps
     - with the RAM macro libraries
     - ``make synth-unit-rp_csr``
   * - rp_cmd, W64 full
     - +22 ps
     - 82,754 cells, 22,637 flops, 15,290 um^2, with the conversion programs and the row stage; the worst path is the ct queue output; bare netlist -22 ps on the row pointers of the conversion programs (K8)
     - ``make synth-unit-rp_cmd``
   * - rp_ecc_dec
     - +83 ps
     -  
     - ``make synth-unit-rp_ecc_dec``
   * - rp_spad at W64 layout (rp_spad_syn)
     - +24 ps
     - 28,419 cells, 110,331 um^2; bare netlist -3,975 ps on the RAM macro pins (K8)
     - ``make synth-unit-rp_spad_syn``
