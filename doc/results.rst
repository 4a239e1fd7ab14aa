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

Synthesis was run at the ASAP7 slow corner against the 2,778 ps clock with ``syn/rp_clock.sdc``, on both
layout-size builds as whole tops and on the units one at a time. A module with type parameters or a choice of
build is synthesized through its wrapper in ``syn/wrappers``. ``make synth-layout`` runs the two layout-size
builds, ``make synth-units`` the rows of rp_lane, rp_ntt, rp_twf, rp_ew and rp_lane_ctrl, and
``make synth-units-all`` every unit on both full-size builds. The full-size builds were not synthesized as whole
tops for this release. The synthesized netlist leaves high-fanout nets, the RAM macro pins among them, for layout
to buffer. The slack given first is therefore the synthesis estimate of the layout, with those buffers, wires and
the clock tree, and the slack of the bare netlist follows it. Static timing of the bare netlist misses the clock
on these nets only (K8). Synthesis trades spare time for area, so slacks of a few picoseconds are normal and do
not mark a critical design. The area includes the RAM macros.

The whole layout-size builds and the units synthesized on the current RTL are given in the following table. The
scratchpad has the same configuration in both full-size builds, and both runs gave the same netlist.

.. list-table::
   :header-rows: 1

   * - Module
     - Slack, estimate / bare
     - Cells
     - Flip-flops
     - RAM macros (area)
     - Area
     - Make target
   * - rp_top_w64_layout
     - +10 ps / -36,869 ps
     - 1,065,875
     - 143,501
     - 984 (208,648 um^2)
     - 341,928 um^2
     - ``make synth-w64_layout``
   * - rp_top_w32_layout
     - +12 ps / -32,298 ps
     - 540,469
     - 119,037
     - 921 (195,937 um^2)
     - 270,610 um^2
     - ``make synth-w32_layout``
   * - rp_spad, W64 full and W32 full
     - +9 ps / -281 ps
     - 244,537
     - 27,093
     - 1,024 (3,434,350 um^2)
     - 3,460,498 um^2
     - ``make synth-spad-w64``, ``make synth-spad-w32``
   * - rp_spad, W64 layout
     - +2 ps / -694 ps
     - 27,349
     - 3,408
     - 32 (107,323 um^2)
     - 110,332 um^2
     - ``make synth-spad-w64_layout``
   * - rp_cmd, W64 full
     - +17 ps / -71 ps
     - 65,472
     - 18,916
     - 17 (3,329 um^2)
     - 13,014 um^2
     - ``make synth-cmd-w64``
   * - rp_cmd, W32 full
     - +11 ps / +34 ps
     - 65,690
     - 18,925
     - 17 (3,329 um^2)
     - 13,018 um^2
     - ``make synth-cmd-w32``
   * - rp_csr, W64 full
     - +531 ps / +434 ps
     - 10,221
     - 2,767
     - 8 (1,835 um^2)
     - 3,384 um^2
     - ``make synth-csr-w64``
   * - rp_csr, W32 full
     - +297 ps / -48 ps
     - 10,232
     - 2,767
     - 8 (1,835 um^2)
     - 3,385 um^2
     - ``make synth-csr-w32``

The latest path of the estimate runs in the lane slice of W64 layout (``a_q`` to ``addend_q``) and in the
element-wise sequencer of W32 layout (``req_valid_q`` to the read data of its result RAM). The worst bare paths
are listed in the following table, with the fan-out of the unbuffered net that makes them miss.

.. list-table::
   :header-rows: 1

   * - Build or unit
     - Start point
     - End point
     - Bare slack
     - Unbuffered net
   * - rp_top_w64_layout
     - ``u_dma.u_key.u_load.fill_beat_q[5]``
     - ``u_dma.u_key.u_load.err_q[7]``
     - -36,869 ps
     - fan-out 195
   * - rp_top_w32_layout
     - ``u_dma.u_key.u_load.fill_beat_q[5]``
     - ``u_dma.u_key.u_load.err_q[1]``
     - -32,298 ps
     - fan-out 195
   * - rp_spad, full size
     - ``req_i``
     - ``rsp_o`` (grant)
     - -281 ps
     - port to port through the arbiter, a third of the period
   * - rp_spad, W64 layout
     - ``g_bank[0].u_bank.write_q``
     - RAM macro ``we_in``
     - -694 ps
     - the write enable of the bank's macros
   * - rp_cmd, W64 full
     - ``u_fetch.u_buffer.read_pending_q``
     - ``u_fetch.u_buffer.ram_count_q[4]``
     - -71 ps
     - fan-out 232
   * - rp_csr, W32 full
     - ``u_basis.fetch_q``
     - ``u_basis.read_q[9]``
     - -48 ps
     - fan-out 170 and 256

The earlier module results are given in the following table.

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
     - +110 ps
     - 34,857 cells, 1,225 flops, 62,645 um^2 (720 RAM macros 59,337 um^2)
     - ``make synth-ew-w64``
   * - rp_ew, W32 full
     - +145 ps
     - 34,456 cells, 1,065 flops, 62,574 um^2
     - ``make synth-ew-w32``
   * - rp_lane_ctrl, W64 full and W32 full
     - +56 ps
     - 17,798 cells, 337 flops, 2,093 um^2; the worst path is the lane request passing through
     - ``make synth-lane_ctrl-w64``, ``make synth-lane_ctrl-w32``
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
   * - rp_ecc_dec
     - +83 ps
     -  
     - ``make synth-unit-rp_ecc_dec``
