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
     - 0.949 (0.950 before the twiddle ring change)
     - ``make test-busy-w64-12``
   * - Busy butterfly slots, N = 2^14, W64 full
     - at least 0.90
     - 0.975, measured before the twiddle ring change
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=14``
   * - Busy butterfly slots, N = 2^10, W64 full
     - reported
     - 0.618, measured before the twiddle ring change
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=10``
   * - Busy butterfly slots, ntt then intt, 8 limbs, N = 2^12 and 2^14, W32 full
     - at least 0.90
     - 0.921 and 0.973, measured before the twiddle ring change
     - ``make test-top-w32-test_busy_slots BUSY_LOG_N=12,14``
   * - Busy butterfly slots, N = 2^16, W64 full
     - reported
     - not measured (K4)
     - ``make perf``
   * - Busy butterfly slots of the transform engine alone (behavioural lanes), 8 limbs, N = 2^10, 2^12, 2^14, 2^16
     - at least 0.90 at 2^12 and 2^14
     - W64 full: 0.610, 0.950, 0.975, 0.986; W32 full: 0.411, 0.921, 0.973, 0.985 (before the twiddle ring change 0.620, 0.950, 0.975, 0.987 and 0.409, 0.923, 0.973, 0.985)
     - ``make perf-ntt-0``, ``make perf-ntt-1``
   * - Busy butterfly slots, layout builds, N = 2^10, 2^11, 2^12
     - reported
     - W64: 0.944, 0.958, 0.970, the same before and after the twiddle ring change; W32: 0.962, 0.974, 0.981, measured before it
     - ``make test-top-w64_layout-test_busy_slots``, ``make test-top-w32_layout-test_busy_slots``
   * - PERF_BFLY against the butterfly cycles the transforms need
     - equal
     - equal in every run
     - the busy-slot targets above
   * - DMA rate alone, ct and key ports, 8,192 beats, 200 and 500 cycles of latency
     - at least 0.98
     - loads 1.000 and 0.982, stores 1.000 and 1.000, equal on both ports
     - ``make test-dma``
   * - Top-level ct rate, four loads back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 1.000 and 0.985 on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate, four stores back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 0.999 and 0.999 on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate by PERF_DMA_CT_BUSY, four against two handles, 200 and 500 cycles of latency
     - at least 0.98
     - loads 0.999 and 0.982, stores 0.998 and 0.998, on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rates as above, W64 full
     - at least 0.98
     - loads 1.000 and 0.985, stores 0.999 and 0.999 at the port; by PERF_DMA_CT_BUSY loads 0.999 and 0.982, stores 0.998 and 0.998
     - ``make test-top-w64-test_dma_rate``
   * - Top-level key rate, parameter-set table of basis (1,024 beats), 200 and 500 cycles of latency
     - reported
     - 0.130 and 0.104
     - ``make test-top-w64_layout-test_dma_rate``
   * - Start of a command on another resident set, different units
     - within 64 cycles
     - 6 cycles
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - Gap on a shared unit, retire(B) - retire(A) - d(B)
     - at most 64 cycles
     - below 0
     - ``make test-top-w64_layout-test_sets_64_cycles``
   * - A load, an ntt and an add on another set behind a ksw, an auto and a modup, start(B) - start(A) / cycles from the first key-port read of A until B reaches its unit, 200 cycles of latency
     - within 64 cycles
     - load 7 / 9, ntt 14 / 13, add 7 / 6 behind ksw and auto; load 7 / 0 or 1, ntt 14 / 4 or 5, add 7 / 0 behind modup; the same on both layout builds (the load behind a ksw waited 275 cycles before)
     - ``make test-ksw-w64_layout-test_sets_behind_ksw``, ``-test_sets_behind_auto``, ``-test_sets_behind_modup``, and the same on ``w32_layout``
   * - Key-record read on the key port beside table reads and a key stream, 50 to 300 cycles of latency
     - within 64 cycles
     - at most 3 cycles; 15 cycles for 24 record reads in the middle of a stream at 300 cycles of latency
     - ``make test-dma`` (``test_stream_clients``, ``test_records_mid_stream``)
   * - Lane depth, request to result
     - about 12 stages
     - 12 cycles, down from 16
     - ``make test-lane``
   * - modup on two resident sets, gap on the shared conversion unit, retire(B) - retire(A) - d(B)
     - at most 64 cycles
     - -327 cycles on W64 layout with two passes in flight (-291 on both layout builds before; W32 layout not run again)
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
     - 8 cycles
     - ``make test-cmd``
   * - Element-wise add over 128 rows, W64 layout
     - scratchpad bound
     - 409 cycles for 384 scratchpad accesses
     - ``make test-ew``
   * - Element-wise copy over 256 rows, W64 layout
     - scratchpad bound
     - 545 cycles for 512 scratchpad accesses
     - ``make test-ew``
   * - ksw at N = 2^12, 6 Q, 2 P, dnum 3, g = 3, w = 24, 200 cycles of latency, W64 full, start to retirement
     - 1.3 x NTT bound, at most 19,968 cycles
     - 18,960 cycles with two constant slots per context and two conversion passes in flight (19,939 before, 22,318 with the first schedule). Busy counters of the run: lanes 16,512, butterflies 15,360, transform engine 16,576, element-wise 2,127, key port 12,714, conversion 13,643, key generator 8,106
     - ``make perf-ksw-w64`` (``test_ksw_target_w24``)
   * - ksw as above, W64 full, w = 9
     - reported
     - 19,836 cycles before the two constant slots, not run again for this release; the key port was busy for 16,384 cycles and the key generator for 15,806, because the streams wait for window space
     - ``make perf-ksw-w64`` (``test_ksw_target_w9``)
   * - ksw as above, W32 full, w = 24
     - reported
     - 11,573 cycles before the two constant slots, not run again for this release, against an NTT bound of 7,680 (128 lanes); lanes 8,256, transform engine 9,452, key port 6,567, conversion 6,685, key generator 4,945
     - ``make perf-ksw-w32``
   * - ksw, layout builds, N = 2^10, l = 3, dnum 3, g = 1, w = 1
     - reported
     - W64 layout 29,745 cycles (l = 3, k = 1, butterfly cycles 12,800), W32 layout 32,726 (l = 3, k = 2, butterfly cycles 16,000); with one limb-digit of window each inner product waits for its stream, so both are bound by the key streams
     - ``make perf-ksw-layout``
   * - Key stream on the key port alone, W64 full, 200 cycles of latency, windows of 32 and 8 limb-digits
     - one beat per cycle
     - 1.000 and 1.000 beats per cycle
     - ``make test-dma`` (``test_stream_rate``)
   * - Key generator, accepted bytes per cycle at the worst primes (just above a power of two), first to last row write
     - at least 64
     - W64 full 73.1 (20 bit) and 72.8 (60 bit); W32 full 67.3 and 67.2 (20 and 31 bit); W64 layout 68.6 and 68.5; W32 layout 64.0 and 64.0, with no margin (K18)
     - ``make test-prng-w64``, ``make test-prng-w32``, ``make test-prng-w64_layout``, ``make test-prng-w32_layout``
   * - Conversion passes back to back, three identical passes handed over in a row, W64 full, N = 2^12: extension of 2 primes to 6 and of 6 to 2, lift of 7, t/q step of 4 to 2, digit of c = 2
     - 64 products per cycle (768, 768, 448, 896 and 512 term cycles)
     - 778.5, 810.5, 458.5, 896 and 650.5 cycles between done pulses (K13); one pass alone 829, 867, 497, 955 and 693
     - ``make perf-bconv-w64``
   * - Conversion passes back to back, W32 layout
     - 64 products per cycle
     - 6,144, 6,144, 3,584 and 7,168, each equal to its term cycles; digit 4,864 against 4,096
     - ``make test-bconv-w32_layout``
   * - Inner-product pass of one limb, 3 digits, N = 2^12, without and with partial sums
     - about 2 cycles per row read
     - W64 full 665 and 772 cycles (576 and 704 read cycles), W32 full 348 and 402 (288 and 352)
     - ``make perf-bconv-w64``, ``make perf-bconv-w32``
   * - Automorphism of one limb, cycles per limb in a stream of limbs
     - a few passes over the limb's rows
     - 2 x rows + about 1 (one row read and one row write per row), for example 1,025.2 at N = 2^16 in W64 full (512 rows)
     - ``make perf-auto-w64``, ``make perf-auto-w32``, ``make perf-auto-w64_layout``, ``make perf-auto-w32_layout``
   * - Exactness over 10^5 coefficients per parameter set and command, Table 1 sets to N = 2^16, both builds
     - exact outside the guard band
     - not measured in full (K17); no wrong coefficient among those checked, at most 3,072 per command (section `Exactness results`_)
     - ``make test-vexact``, ``make test-exact``
   * - Exactness over 3,072 coefficients per command, Table 1 set of N = 2^12, W64 and W32 exactness configurations
     - exact outside the guard band
     - exact, 0 wrong outside the band, 8 to 10 inside it (modup, moddown, tqscale), 0 for rescale
     - ``make test-exact-ci``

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
rows of the whole builds marked "without conversion" were run before rp_bconv and rp_scale joined the top level,
and no whole build was synthesized again after the key generator, the key streams and rp_auto joined it; those
units were synthesized on their own.
The scratchpad has the same configuration in both full-size builds, and both runs gave the same netlist.

.. list-table::
   :header-rows: 1

   * - Module
     - Slack, estimate / bare
     - Cells
     - Flip-flops
     - RAM macros (area)
     - Area
     - Make target
   * - rp_top_w64_layout, every unit, before the DMA, multiplier and automorphism changes of this release
     - +37 ps / not timed
     - 2,576,494
     - 337,534
     - not recorded
     - 536,788 um^2
     - ``make synth-w64_layout``
   * - rp_top_w32_layout, every unit, before the DMA, multiplier and automorphism changes of this release
     - +17 ps / -36,137 ps (``fill_beat_q`` to ``err_q`` of the DMA load engine, since fixed)
     - 1,506,509
     - 289,713
     - not recorded
     - 387,992 um^2
     - ``make synth-w32_layout``
   * - rp_top_w64_layout, with the conversion units
     - +66 ps / -36,286 ps
     - 2,079,314
     - 198,144
     - 1,047 (217,906 um^2)
     - 467,863 um^2
     - ``make synth-w64_layout``
   * - rp_top_w64_layout, without conversion
     - +10 ps / -36,869 ps
     - 1,065,875
     - 143,501
     - 984 (208,648 um^2)
     - 341,928 um^2
     - ``make synth-w64_layout``
   * - rp_top_w32_layout, with the conversion units
     - +1 ps / -36,909 ps
     - 1,002,060
     - 184,901
     - 929 (199,498 um^2)
     - 333,310 um^2
     - ``make synth-w32_layout``
   * - rp_top_w32_layout, without conversion
     - +12 ps / -32,298 ps
     - 540,469
     - 119,037
     - 921 (195,937 um^2)
     - 270,610 um^2
     - ``make synth-w32_layout``
   * - rp_prng, W64 full
     - +71 ps / +87 ps
     - 617,628
     - 154,195
     - 4 (1,101 um^2)
     - 93,108 um^2
     - ``make synth-prng-w64``
   * - rp_prng, W32 full, with the second chunk buffers
     - +20 ps / +108 ps
     - 720,627
     - 153,466
     - 4 (1,101 um^2)
     - 98,269 um^2
     - ``make synth-prng-w32``
   * - rp_auto, W64 full, with the sliced row buffer
     - +48 ps / -20,957 ps
     - 106,354
     - not recorded
     - 184
     - 26,418 um^2
     - ``make synth-auto-w64``
   * - rp_auto, W32 full, with the sliced row buffer
     - +126 ps / -21,286 ps
     - 120,324
     - not recorded
     - 184
     - 28,033 um^2
     - ``make synth-auto-w32``
   * - rp_dma, W64 full, with the per-column slot copies
     - +61 ps / -18,587 ps
     - 366,186
     - 37,945
     - not recorded
     - 83,955 um^2
     - ``make synth-dma-w64``
   * - rp_dma, W64 layout
     - +92 ps / -1,869 ps
     - 82,199
     - 16,168
     - not recorded
     - not recorded
     - ``make synth-dma-w64_layout``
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
   * - rp_cmd, W64 full, with the separate load and store walker
     - +22 ps / -436 ps
     - 122,410
     - 34,749
     - not recorded
     - not recorded
     - ``make synth-cmd-w64``
   * - rp_cmd, W64 full, earlier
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

The 16x16 blocks of the lanes, the twiddle multipliers and the conversion columns are plain multiplies that
synthesis maps, added in carry-save rows. The units before and after that change are compared in the following
table, W64, each as cells, area in um^2, estimate slack and bare slack. The "after" figures of rp_ntt were taken
before the twiddle table port copies were made to load only on an access to their own RAM, and those of the
conversion column before the high half of T moved to stage 3 of rp_mont.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Make target
   * - rp_lane_slice
     - 78,181 / 8,904.7 / +26 / -37 ps
     - 59,435 / 7,331.0 / +10 / -215 ps
     - ``make synth-unit-rp_lane_slice``
   * - rp_bconv_col
     - 122,836 / 14,481.5 / +31 / -200 ps
     - 92,209 / 11,993.9 / +39 / -584 ps
     - ``make synth-unit-rp_bconv_col``
   * - rp_twf_mul
     - 33,688 / 3,959.6 / +486 / +334 ps
     - 23,765 / 3,142.8 / +5 / -167 ps
     - ``make synth-unit-rp_twf_mul``
   * - rp_twf, W64 full
     - 672,225 / 281,278.4 / +2 / -18,997 ps
     - 500,186 / 267,097.2 / +1 / -1,569 ps
     - ``make synth-twf-w64``
   * - rp_ntt, W64 full
     - 1,130,624 / 360,193.3 / +8 / -24,281 ps
     - 952,924 / 346,079.4 / +12 / -20,689 ps
     - ``make synth-ntt-w64``
   * - rp_scale, W64 layout, two passes in flight
     - +409 / -814 ps (slack only)
     - +196 / -1,430 ps (slack only)
     - ``make synth-scale-w64_layout``
   * - rp_bconv, W64 layout, with the term sequencer module
     - +5 / -2,208 ps (slack only)
     - +20 / -2,194 ps (slack only)
     - ``make synth-bconv-w64_layout``

The C++ that Verilator writes for the exactness configuration fell from 492 MB (1.67 GB peak) to 108 MB
(0.93 GB) and that of the full-size lane array from about 1 GB to 109 MB. The exactness configuration then ran
at 41 cycles per second under Verilator on the shared machine at a load of 25 to 35, and the lane testbench at
95 (``make test-vlane``). Neither had a figure before the change, because their models did not finish compiling
within the step limit on the loaded machine. The W64 layout top was not measured.

The earlier module results are given in the following table.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst slack
     - Note
     - Make target
   * - rp_lane, W64 full, all 64 lanes, 12 stages
     - +7 ps
     - 5,003,322 cells, 316,959 flops, 573,838 um^2 (12 RAM macros 3,302 um^2); bare netlist -270 ps on the stage 6 operand select of the second product, nets of fanout 43 and 22 (K8)
     - ``make synth-lane-w64``
   * - rp_lane, W32 full, all 128 lanes, 12 stages
     - +4 ps
     - 2,899,441 cells, 289,533 flops, 345,453 um^2; bare netlist -539 ps on the same stage 6 path, a net of fanout 30 (K8)
     - ``make synth-lane-w32``
   * - rp_lane, W64 full, at RP_LANE_LAT = 16
     - +45 ps
     - 4,895,985 cells, 359,011 flops, 575,945 um^2; bare netlist +87 ps
     - ``make synth-lane-w64``
   * - rp_lane, W32 full, at RP_LANE_LAT = 16
     - +15 ps
     - 2,884,150 cells, 337,253 flops, 354,888 um^2; bare netlist -336 ps on the stage 3 result select, nets of fanout 34 and 31 (K8)
     - ``make synth-lane-w32``
   * - rp_ntt with rp_twf, movers and permutation, W64 full
     - +16 ps
     - 1,170,071 cells, 111,997 flops, 362,591 um^2 (1,096 RAM macros 232,207 um^2)
     - ``make synth-ntt-w64``
   * - rp_ntt with rp_twf, movers and permutation, W32 full
     - +25 ps
     - 1,152,688 cells, 133,461 flops, 292,917 um^2 (832 RAM macros 159,557 um^2)
     - ``make synth-ntt-w32``
   * - rp_twf, W64 full, 16 pool multipliers
     - +20 ps
     - 674,785 cells, 45,653 flops, 281,351 um^2 (736 RAM macros 202,538 um^2)
     - ``make synth-twf-w64``
   * - rp_twf, W32 full, 64 pool multipliers
     - +8 ps
     - 698,155 cells, 67,632 flops, 212,958 um^2 (472 RAM macros 129,889 um^2)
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
     - +62 ps
     - 268,355 cells, 25,699 flops, 57,464 um^2; the worst path is the write data select of the bus output
     - ``make synth-dma_port-w64``
   * - rp_dma at W64 layout
     - +58 ps
     - 110,052 cells, 21,130 flops, 76,775 um^2; the address increments are built as 16-bit carry-select groups
     - ``make synth-dma-w64_layout``
   * - rp_dma, W64 full
     - +27 ps
     - 411,321 cells, 50,118 flops, 108,295 um^2; the worst path is the address step of the store engine
     - ``make synth-dma-w64``
   * - rp_lane_slice, W64, 12 stages
     - +26 ps
     - one lane, 78,181 cells, 4,930 flops, 8,905 um^2; at RP_LANE_LAT = 16 +345 ps and 5,581 flops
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
   * - rp_bconv at W64 layout (8 columns)
     - +5 ps
     - 1,000,162 cells, 67,236 flops, 122,595 um^2 (32 RAM macros 3,813 um^2); bare netlist -2,208 ps on the scratchpad grant net of fanout 25 (K8)
     - ``make synth-bconv-w64_layout``
   * - rp_bconv_col, W64, one column
     - +1 ps
     - 122,962 cells, 7,673 flops, 14,478 um^2; bare netlist -382 ps from a control input port, which is a register inside rp_bconv
     - ``make synth-unit-rp_bconv_col``
   * - rp_spad at W64 layout (rp_spad_syn)
     - +24 ps
     - 28,419 cells, 110,331 um^2; bare netlist -3,975 ps on the RAM macro pins (K8)
     - ``make synth-unit-rp_spad_syn``

The twiddle ring was reduced from two limb tables of N = 2^16 to the largest table and the lead of the next
group, and its table was split into slices with their own address and enable registers. The synthesis of
the units before and after that change is compared in the following table. The slack is given as the
synthesis estimate of the layout and for the bare netlist, and the fanout is the number of macro pins on
the worst twiddle table address net. Both runs were made on the same source apart from the change.

.. list-table::
   :header-rows: 1

   * - Unit and make target
     - RAM macros
     - Area (um^2)
     - Slack, estimate and bare
     - Macro pins per table address net
   * - rp_ntt, W64 full, ``make synth-ntt-w64``
     - 1,544 before, 1,096 after
     - 486,923 before, 362,591 after
     - +7 and -166,984 ps before, +16 and -24,782 ps after
     - 1,024 before, 36 after
   * - rp_ntt, W32 full, ``make synth-ntt-w32``
     - 1,024 before, 832 after
     - 347,275 before, 292,917 after
     - -83 and -82,881 ps before, +25 and -16,323 ps after
     - 512 before, 20 after
   * - rp_twf, W64 full, ``make synth-twf-w64``
     - 1,184 before, 736 after
     - 406,927 before, 281,351 after
     - +77 and -166,065 ps before, +20 and -18,838 ps after
     - 1,024 before, 36 after
   * - rp_twf, W32 full, ``make synth-twf-w32``
     - 664 before, 472 after
     - 266,311 before, 212,958 after
     - +38 and -81,941 ps before, +8 and -19,077 ps after
     - 512 before, 20 after

After the change the bare netlist of rp_ntt at W64 full misses the clock first on the enables of the local
transform buffers, which reach 180 macro pins each, and the address of the constant and seed tables of
rp_twf_const reaches 144 (K8).

Exactness results
-----------------

The exactness runs on the integrated design are given in the following table. They ran on the exactness
configurations of the testbench (8 lanes, full prime lists, N = 2^10), ``CFG_SEL`` 4 for W64 and 5 for W32, on
a shared machine. Each run checks one command of three polynomials (3,072 coefficients) per scaling command,
with the directed inputs in the first polynomial; moddown on the W32 N = 2^16 set fits two (2,048). ``make test-exact-ci`` ran both N = 2^12 sets on the simulator
and ``make test-vexact-ci`` ran the W32 one under Verilator. The other sets ran through their own targets with
``EXACT_COEFS=1024``, which gives one command per scaling command. Runs not finished at the time limit were
stopped, and their counts are those of the commands that retired before. No set reached the 10^5 coefficients
per command of the target, so the target is not measured (K17). No coefficient was wrong outside the guard band,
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

Layout results
--------------

``make pnr`` takes the layout-size builds unit by unit through their wrappers in ``syn/wrappers``, from one
``config.mk`` per build (``syn/pnr/<build>``) and ``syn/rp_clock.sdc``, which gives separate minimum and maximum
delays on every port. The whole tops are 1.5 million (W32) and 2.6 million (W64) cells, so they were not taken
whole (known issue K3). Each run below ended with every net routed. Slacks are setup / hold at 2,778 ps.
``make pnr-report-<build>`` prints these figures from the flow's reports, and ``make eqcheck-<unit>-<build>``
checks the routed netlist against the RTL. The runs are given in the following table.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Utilization
     - WC setup / hold
     - BC setup / hold
     - DRC
     - Result
     - Equivalence
   * - W64 layout, rp_csr
     - 17,732
     - 51.1%
     - +1,307.4 / +39.5 ps
     - +1,606.0 / +30.8 ps
     - 0
     - pass
     - equal
   * - W64 layout, rp_lane_ctrl
     - 10,309
     - 4.9%
     - +549.3 / +72.1 ps
     - +746.5 / +33.3 ps
     - 0
     - pass
     - equal
   * - W64 layout, rp_auto
     - 17,059
     - 57.0%
     - +849.1 / +13.4 ps
     - +1,388.3 / +18.8 ps
     - 0
     - pass
     - equal
   * - W64 layout, rp_ew
     - 67,628
     - 57.4%
     - +577.4 / +13.9 ps
     - +1,258.2 / +20.9 ps
     - 0
     - pass
     - equal
   * - W64 layout, rp_dma
     - 212,216
     - 62.0%
     - +39.5 / -149.7 ps
     - +654.0 / -56.4 ps
     - 0
     - hold missed
     - undecided
   * - W64 layout, rp_scale
     - not reported
     - not reported
     - not timed
     - not timed
     - 3,423
     - DRC, two attempts
     - equal (on the failed layout)
   * - W32 layout, rp_csr
     - 16,326
     - 50.0%
     - +1,348.7 / +20.8 ps
     - +1,620.6 / +27.8 ps
     - 0
     - pass
     - equal
   * - W32 layout, rp_lane_ctrl
     - 6,114
     - 10.7%
     - +624.7 / +72.8 ps
     - +775.8 / +33.2 ps
     - 0
     - pass
     - equal
   * - W32 layout, rp_ew
     - 62,926
     - 52.7%
     - +686.4 / +49.6 ps
     - +1,312.9 / +24.1 ps
     - 0
     - pass
     - equal
   * - W32 layout, rp_auto
     - 22,432
     - 48.8%
     - +872.4 / +14.7 ps
     - +1,395.0 / +18.8 ps
     - 0
     - pass
     - equal

The rp_auto rows were laid out before the row buffer was sliced. The cmd, ntt, lane, bconv and prng units of
both builds and the scale, spad and dma units of W32 layout were not laid out. The gate-level test was run on the
RTL top only (K3).

Formal proofs
-------------

``make formal`` runs every proof of ``dv/formal`` with SymbiYosys, each from its own folder, and passes a proof
only on PASS. Every proved property is also a concurrent assertion at the end of its unit, which the simulator
runs with the unit's tests. The proofs are listed in the following table. Run one after the other
(``make formal-<proof>``) on the loaded shared machine, the nine proofs took 604 seconds in all, of which ``cmd_sb``
took 83 seconds, ``cmd_fifo`` 139 seconds and ``spad_arb`` 311 seconds. ``credits`` took 66 seconds and
``credits_cover`` 5 seconds when they ran again with the assumption given below.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Mode
   * - ``split``
     - rp_dma_split
     - the two bursts add up to the request, no burst crosses 4 KiB, a split happens exactly when the request crosses a page
     - unbounded, 64-bit address, 1 to 16 beats
   * - ``fifo``, ``fifo_ram``
     - rp_fifo in flops and with its RAM body
     - count, full and empty exact (empty with at most a one-cycle gap for the RAM body), two tracked words leave in order and once
     - unbounded (PDR), depth 3 and 4
   * - ``cmd_fifo``
     - rp_cmd_fifo
     - order and once across a flush, at most DEPTH + 4 words held, push ready falls only with DEPTH + 2 or more held, one-cycle empty gap
     - unbounded (PDR), depth 4
   * - ``spad_arb``
     - rp_spad_arb
     - one grant per cycle, only to a requesting port, every request granted within 14 cycles counting the grant cycle
     - unbounded (PDR), 7 ports, STARVE 8
   * - ``cmd_sb``
     - rp_cmd_sb
     - issue at the allocation pointer into a free context, never twice, never ahead of an earlier command that conflicts by the hazard rules (written apart from the design's), parents by the source-writer rule, for a footprint that may change in any cycle
     - unbounded (induction, depth 6), product sizes
   * - ``cmd_retire``
     - rp_cmd_retire
     - oldest first, once, only when complete, record sequence and fields as written at issue, a failed or poisoned command never retires OK
     - unbounded (induction, depth 6), product sizes
   * - ``credits``, ``credits_cover``
     - rp_key_walk
     - credits never above w, a spend always finds a credit, credits and those owed add up to w while a stream runs, returned credits dropped while it skips, a stream takes exactly digits x positions steps
     - unbounded (induction, closes at 2), 3-bit counts; the cover run reaches its 4 points

The input assumptions of each proof are written in its harness. Each is a rule that the neighbouring units keep,
and each is checked by a concurrent assertion that the simulator runs in the unit and top-level tests, as listed
in the following table. Where the assertion sits in the unit under proof, it checks that unit's inputs as its
neighbours drive them. The proofs of the FIFOs also restrict the pushed words to a filler and two tracked words,
which abstracts the data and constrains no neighbour.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Assertion in simulation
   * - ``split``
     - the request is beat-aligned and 1 to 16 beats long
     - ``read_aligned`` and ``read_size`` of rp_dma_client, ``dma_aligned`` of rp_cmd_walk for the ciphertext micro-operations; the load and store engines split requests of the constant 16 beats and step their addresses by whole chunks, which no assertion of rp_dma_load or rp_dma_store checks
   * - ``cmd_fifo``
     - a push only while push ready is high or with a flush, a pop only of a valid head
     - ``no_overflow`` and ``no_underflow`` of rp_cmd_fifo
   * - ``spad_arb``
     - a request stays valid until its grant
     - ``held_until_grant`` of rp_spad_arb and ``req_stable`` of rp_spad
   * - ``cmd_sb``
     - only the oldest busy context frees
     - ``free_in_order`` of rp_cmd_sb and ``retire_oldest_once`` of rp_cmd_retire (also proved by ``cmd_retire``)
   * - ``cmd_retire``
     - a record is written into the context at the allocation pointer, which is not busy
     - ``alloc_free_slot`` of rp_cmd_sb (also proved by ``cmd_sb``), ``issue_into_free`` of rp_cmd_retire and ``alloc_idle`` of rp_cmd_ctx
   * - ``cmd_retire``
     - only a busy context is complete, and it stays complete until it frees
     - ``complete_busy`` and ``complete_held`` of rp_cmd_ctx
   * - ``cmd_retire``
     - the taint of the oldest context no longer changes
     - ``taint_final`` of rp_cmd_ctx (a context without parents keeps its taint), with ``parents_at_alloc`` and ``parents_busy`` (the parents are contexts in flight at issue, so they are older)
   * - ``cmd_retire``
     - the write port answers only writes it has taken
     - ``response_expected`` of rp_cmd_retire
   * - ``credits``
     - a spend only with a credit held, inside a running stream that does not skip and does not start
     - ``credit_spent_only_when_held`` and ``spend_in_stream`` of rp_key_walk
   * - ``credits``
     - a step only inside a running stream, and a stream starts with a group of at least one digit
     - ``step_while_active`` and ``start_with_group`` of rp_key_walk
   * - ``credits``
     - the credits returned to the stream's context while it runs and does not skip never exceed the window space it owes
     - ``credits_owed`` of rp_key_walk

The credits proof assumed before this release that no credit of the stream's context exceeds the window space
owed. ``test_ksw_ecc_error`` (``make test-ksw-w64_layout-test_ksw_ecc_error``) broke that rule in the key
generator's walk once ``credits_owed`` checked it: a stream unit that aborts returns the events of limb-digits it
never walked, and the skipped inner products behind them return credits to a stream that skips and drops them.
The assumption now holds only for a running stream that does not skip, and the proof passes with it.

The scoreboard proof assumed before this release that a waiting candidate's footprint stays the same for one
cycle before it issues. rp_cmd_sb now registers the compared footprint and issues only when the footprint of the
issue cycle equals it (section Decode of the microarchitecture), and the proof runs without that assumption.

Coverage
--------

The line and branch coverage of the final CI run of this release (``make coverage-report`` after ``make ci``) is
given in the following table. It merges the unit testbenches, the transform cases and the W32 layout top-level
cases of CI, run under Verilator; the W64 layout share (``make coverage-w64``) was not part of it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
   * - rp_cmd
     - 98.4%
     - 97.7%
     - pass
   * - rp_csr
     - 98.8%
     - 99.2%
     - pass
   * - rp_dma
     - 96.6%
     - 97.8%
     - pass
   * - rp_spad
     - 91.8%
     - 93.8%
     - pass
   * - rp_lane
     - 95.9%
     - 96.7%
     - pass
   * - rp_ntt
     - 85.1%
     - 90.3%
     - miss (K24)
   * - rp_twf
     - 97.4%
     - 98.3%
     - pass
   * - rp_ew
     - 100.0%
     - 100.0%
     - pass
   * - rp_bconv
     - 88.7%
     - 100.0%
     - miss (K24)
   * - rp_scale
     - 100.0%
     - 100.0%
     - pass
   * - rp_auto
     - 94.7%
     - 98.4%
     - pass
   * - rp_prng
     - 99.6%
     - 97.8%
     - pass
   * - packages and top level
     - 81.3% (33 lines excluded)
     - 100.0%
     - miss (K24)
   * - total
     - 95.7%
     - 97.5%
     - pass

Of the cover points, 101 were hit, one is waived (status UNSUPPORTED), and 6 points of the plan and 39 bound
points are unhit (K24).
