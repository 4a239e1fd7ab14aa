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
   * - Exactness over 10^5 coefficients per parameter set and command, Table 1 sets to N = 2^16, both builds
     - exact outside the guard band
     - not measured in full (K13); no wrong coefficient among those checked, at most 3,072 per command (section `Exactness results`_)
     - ``make test-vexact``, ``make test-exact``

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

Exactness results
-----------------

The exactness runs on the integrated design are given in the following table. They ran on the exactness
configurations of the testbench (8 lanes, full prime lists, N = 2^10), ``CFG_SEL`` 4 for W64 and 5 for W32, on
a shared machine. Each run checks one command of three polynomials (3,072 coefficients) per scaling command,
with the directed inputs in the first polynomial; moddown on the W32 N = 2^16 set fits two (2,048). ``make test-exact-ci`` ran both N = 2^12 sets on the simulator
and ``make test-vexact-ci`` ran the W32 one under Verilator. The other sets ran through their own targets with
``EXACT_COEFS=1024``, which gives one command per scaling command. Runs not finished at the time limit were
stopped at 00:46 UTC, and their counts are those of the commands that retired before. No set reached the 10^5 coefficients
per command of the target, so the target is not measured (K13). No coefficient was wrong outside the guard band,
and none inside it beyond the allowed off-by-one. The columns list the commands in the order modup, moddown,
tqscale, rescale. rescale is not built in W32.

.. list-table::
   :header-rows: 1

   * - Build, Table 1 set, Q + P primes
     - Coefficients checked per command
     - Inside the guard band
     - Wrong
     - Simulator, state, cycles, time
     - Make target
   * - W64, 2^12, 2 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072, rescale 3,072
     - 8, 8, 10, 0
     - 0, 0, 0, 0
     - the simulator, finished, 46,208 cycles, 736 s
     - ``make test-exact-ci``
   * - W64, 2^13, 4 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072, rescale 3,072
     - 8, 8, 10, 0
     - 0, 0, 0, 0
     - the simulator, finished, 64,657 cycles, 1236 s
     - ``make test-exact-exact-w64_exact-13 EXACT_COEFS=1024``
   * - W64, 2^14, 8 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072, rescale 3,072
     - 8, 8, 10, 0
     - 0, 0, 0, 0
     - the simulator, finished, 108,037 cycles, 493 s
     - ``make test-exact-exact-w64_exact-14 EXACT_COEFS=1024``
   * - W64, 2^15, 15 + 4
     - modup 3,072, moddown 3,072, tqscale not reached, rescale not reached
     - 8, 8, none, none
     - 0, 0, none, none
     - the simulator, stopped at the time limit, 91,685 cycles, 1254 s
     - ``make test-exact-exact-w64_exact-15 EXACT_COEFS=1024``
   * - W64, 2^16, 30 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072, rescale not reached
     - 8, 8, 10, none
     - 0, 0, 0, none
     - the simulator, stopped at the time limit, 303,101 cycles, 3737 s
     - ``make test-exact-exact-w64_exact-16 EXACT_COEFS=1024``
   * - W32, 2^12, 4 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072
     - 8, 8, 10
     - 0, 0, 0
     - the simulator, finished, 51,108 cycles, 382 s
     - ``make test-exact-ci``
   * - W32, 2^12, 4 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072
     - 8, 8, 10
     - 0, 0, 0
     - Verilator, finished, 51,101 cycles, 762 s
     - ``make test-vexact-ci``
   * - W32, 2^13, 8 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072
     - 8, 8, 10
     - 0, 0, 0
     - Verilator, finished, 84,181 cycles, 1806 s
     - ``make test-vexact-exact-w32_exact-13 EXACT_COEFS=1024``
   * - W32, 2^14, 15 + 4
     - modup 3,072, moddown 3,072, tqscale 3,072
     - 8, 8, 10
     - 0, 0, 0
     - Verilator, finished, 142,121 cycles, 482 s
     - ``make test-vexact-exact-w32_exact-14 EXACT_COEFS=1024``
   * - W32, 2^15, 29 + 4
     - modup 3,072, moddown 3,072, tqscale not reached
     - 8, 8, none
     - 0, 0, none
     - Verilator, stopped at the time limit, 140,565 cycles, 1330 s
     - ``make test-vexact-exact-w32_exact-15 EXACT_COEFS=1024``
   * - W32, 2^16, 58 + 4
     - modup 3,072, moddown 2,048, tqscale not reached
     - 8, 8, none
     - 0, 0, none
     - Verilator, stopped at the time limit, 224,065 cycles, 2351 s
     - ``make test-vexact-exact-w32_exact-16 EXACT_COEFS=1024``

The cycles include the 8,300 cycles of reset, ring set-up and the basis command. The time runs from the first
scaling command. A command of 3,072 coefficients took 9,500 to 25,000 cycles on the N = 2^12 and 2^13 sets, and
a modup took 22,000 to 115,000 cycles on the N = 2^14 and 2^16 sets. 10^5 coefficients need 33 commands per
scaling command, so by these figures the full measurement takes about 1.3 million cycles for the W64 N = 2^12
set, about 11 million for the W64 N = 2^16 set, 16 million for the W32 one and about 55 million over all ten
runs. On the shared machine both simulators ran these configurations at 60 to 290 cycles per second, which
puts the full measurement at about 40 hours with four runs at a time. Under Verilator the model spends most of
its time in the combinational logic of the conversion array, evaluated again on every input change, so it ran
no faster than the simulator (the W32 N = 2^12 subset at 59 cycles per second against 126 on the simulator).
The W64 model took 54 minutes to compile and the W32 model 14 minutes.
