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
     - 0.960 (6,144 butterfly cycles in 6,398) on the RTL of 9a20025, the same as before the two set-up cycles of ksw and auto, against 0.949 before the tile issue and twiddle start changes
     - ``make test-busy-w64-12``
   * - Busy butterfly slots, ntt then intt, 8 limbs, N = 2^14, W64 full
     - at least 0.90
     - 0.987 (28,672 butterfly cycles in 29,063) on the RTL of 9a20025, the same as before the two set-up cycles of ksw and auto, against 0.975 before the tile issue and twiddle start changes
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=14``
   * - Busy butterfly slots, N = 2^10, W64 full
     - reported
     - 0.618, measured before the twiddle ring change
     - ``make test-top-w64-test_busy_slots BUSY_LOG_N=10``
   * - Busy butterfly slots, ntt then intt, 8 limbs, N = 2^12 and 2^14, W32 full
     - at least 0.90
     - 0.925 (3,072 butterfly cycles in 3,322) and 0.984 (14,336 in 14,570) on the RTL of 9a20025, the same as before the two set-up cycles of ksw and auto, against 0.920 and 0.973 before the tile issue and twiddle start changes
     - ``make test-top-w32-test_busy_slots BUSY_LOG_N=12,14``
   * - One limb at N = 2^16, ntt then intt of one handle back to back, 8 limbs, W64 full
     - 8,192 cycles per limb
     - 8,212.1 cycles per limb, 0.2% above 8,192 (66,020 cycles to the retirement of the ntt). PERF_BFLY is exactly 8,192 per limb, so busy slots are 0.998. The RTL before the tile issue and twiddle start changes gave 8,306.1 (0.986). The rest is the fill and drain of the stream and two turns between passes (K4)
     - ``RP_PERF_LIMBS=8 make perf-ntt16-w64`` (31 minutes of simulation at a load of about 8)
   * - Busy butterfly slots of the transform engine alone (behavioural lanes), 8 limbs, N = 2^10, 2^12, 2^14, 2^16
     - at least 0.90 at 2^12 and 2^14
     - W64 full: 0.615, 0.961, 0.987, 0.998; W32 full: 0.417, 0.927, 0.984, 0.997 (before the tile issue and twiddle start changes 0.610, 0.950, 0.975, 0.986 and 0.411, 0.921, 0.973, 0.985)
     - ``make perf-ntt-0``, ``make perf-ntt-1``
   * - Busy butterfly slots, layout builds, N = 2^10, 2^11, 2^12
     - reported
     - W64: 0.962, 0.973, 0.994; W32: 0.981, 0.991, 0.994, against 0.944, 0.958, 0.970 and 0.962, 0.974, 0.981 before the tile issue and twiddle start changes
     - ``make test-top-w64_layout-test_busy_slots``, ``make test-top-w32_layout-test_busy_slots``
   * - PERF_BFLY against the butterfly cycles the transforms need
     - equal
     - equal in every run
     - the busy-slot targets above
   * - DMA rate alone, ct and key ports, 8,192 beats, 200 and 500 cycles of latency
     - at least 0.98
     - loads 1.000 and 0.987, stores 1.000 and 1.000, equal on both ports
     - ``make test-dma``
   * - DMA rate alone, ct port, four images 64 m bytes past a 4 KiB boundary (m = 1, 7, 15, 42), 500 cycles of latency, W64 full
     - 0.982 for loads, 1.000 for stores
     - loads 0.981 to 0.982, stores 1.000, a miss for m = 1 and 15 (K47)
     - ``make test-dma``
   * - Top-level ct rate, four loads back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 1.000 and 0.990 on both layout builds (K5)
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate, four stores back to back (4,096 beats), first to last beat, 200 and 500 cycles of latency
     - at least 0.98
     - 0.999 and 0.999 on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rate by PERF_DMA_CT_BUSY, four against two handles, 200 and 500 cycles of latency
     - at least 0.98
     - loads 0.999 and 0.987, stores 0.998 and 0.998, on both layout builds
     - ``make test-top-w64_layout-test_dma_rate``, ``make test-top-w32_layout-test_dma_rate``
   * - Top-level ct rates as above, W64 full
     - at least 0.98
     - not run on this RTL (K5)
     - ``make test-top-w64-test_dma_rate``
   * - Top-level ct rates, four loads and then four stores, images 64 m bytes past a 4 KiB boundary (m = 1, 5, 11, 15), 500 cycles of latency, W32 layout and W64 layout
     - at least 0.98
     - loads 0.975 at the port and 0.968 by PERF_DMA_CT_BUSY in 260 read bursts (256 for aligned images) on both layout builds, stores 0.999 and 0.998 on W64 layout and 0.996 and 0.994 on W32 layout, a miss (K46)
     - ``make test-top-w32_layout-test_dma_rate_offset``, ``make test-top-w64_layout-test_dma_rate_offset``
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
   * - A load, an ntt and an add on another set written to the ring 1,000 cycles after the largest ksw or auto of the build issued, cycles from reaching the decoder to issue / from issue to the lanes
     - within 64 cycles of reaching the decoder
     - behind the ksw, 7 / ntt 4 and add 3,571 on W64 layout (l = 3, c = 1, dnum 3; 3,647 was recorded before and the tree of that record gives 3,571 when run again) and 7 / 4 and 3,648 on W32 layout (l = 6, c = 2, dnum 6); behind the auto, 7 / 4 and 2,096 on W64 layout (l = 2, c = 2, dnum 2, whose program had ended before the commands arrived) and 7 / 4 and 3,516 on W32 layout (l = 6, c = 1, dnum 6). The load reaches the ciphertext port 3 cycles after its issue. The ntt and the add finish 15,700 to 88,202 cycles before the key switch and retire 6 and 9 cycles after it, in ring order. The add waits for the transform engine, which the key switch keeps busy, for at most 2,048 cycles and then for the engine to drain. Before the walked lane queue the ntt and the add reached the lanes 17,224 to 17,230 (ksw) and 16,570 to 16,573 (auto) cycles after their issue on W64 layout, and 11,957 to 11,963 and 13,780 to 13,786 on W32 layout (K20)
     - ``make test-ksw-<build>-test_sets_mid_ksw``, ``-test_sets_mid_auto``
   * - A ninth command, an ntt on a third set, behind a ksw and seven loads that passed it, start(B) - start(A), 200 cycles of latency
     - within 64 cycles
     - 7 (W64 layout) and 7 (W32 layout) with 16 contexts; 301 and 237 with eight, and 16,134 and 18,470 before finished commands freed their contexts
     - ``make test-review-<build>-test_review_eighth_behind_ksw``
   * - A store behind a ksw and the load it reads, which passed the ksw, start of the store after the load
     - as without the ksw
     - 343 (W64 layout) and 279 (W32 layout) cycles, as without the ksw; 16,174 and 18,509 before
     - ``make test-review-<build>-test_review_dependent_behind_ksw``
   * - Key stream of a ksw whose window holds the whole key, 500 cycles of latency, layout builds
     - at least 0.98 beats per cycle, as ``ct``
     - 0.938 on W64 layout, a miss (K33); 0.998 on W32 layout (0.931 before the key port held its reserves on top of 32)
     - ``make test-review-<build>-test_review_stream_rate_500``
   * - Key-record read on the key port beside table reads and a key stream, 50 to 300 cycles of latency
     - within 64 cycles
     - at most 4 cycles; 15 cycles for 24 record reads in the middle of a stream at 300 cycles of latency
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
   * - ksw of an evaluation-domain source at N = 2^12, 6 Q, 2 P, dnum 3, g = 3, w = 24, 200 cycles of latency, W64 full, start to retirement
     - 1.3 x NTT bound, at most 19,968 cycles
     - 18,545 cycles on the RTL with the hoisted rotations, whose key-switching set-up takes two cycles more (18,543 before), with three conversion buffers, the two lane queues and the transform tile issue (18,709 with three conversion buffers alone, 18,960 with two, 19,939 before the two constant slots per context, 22,318 with the first schedule). Busy counters of the run: lanes 16,512, butterflies 15,360, transform engine 16,164, element-wise 2,138, key port 12,719, conversion 13,085, key generator 8,021
     - ``make test-ksw-w64-test_ksw_target_w24``, one half of ``make perf-ksw-w64``
   * - ksw as above, evaluation-domain source, W64 full, w = 9
     - 1.3 x NTT bound, at most 19,968 cycles
     - 18,478 cycles on the RTL with the hoisted rotations (18,476 before), met by 1,490 (18,936 before the third conversion buffer, 19,836 before the two constant slots). Busy counters of the run: lanes 16,512, butterflies 15,360, transform engine 16,199, element-wise 2,036, key port 14,559, conversion 13,136, key generator 13,996
     - ``make test-ksw-w64-test_ksw_target_w9``, one half of ``make perf-ksw-w64``
   * - ksw as above with a decomposed key (beta = 2, r' = 3 T primes of 60 bits), W64 full, w = 3
     - reported, no target
     - 61,700 cycles from start to retirement. Busy counters of the run: lanes 24,960, butterflies 24,192,
       transform engine 26,046, element-wise 1,365, key port 47,804, conversion 16,287, key generator 0
     - ``make perf-klss-w64`` (``make test-klss-w64-test_klss_target``)
   * - ksw as above with the same decomposed key, W64 full, w = 6
     - reported, no target
     - 51,188 cycles. Both halves stream 72 limb-digits (36,864 beats) against the 24 of the hybrid streamed half,
       and the key port was busy for 37,292 cycles. Busy counters of the run: lanes 24,960, butterflies 24,192,
       transform engine 26,056, element-wise 1,365, conversion 16,880, key generator 0
     - ``make perf-klss-w64``
   * - ksw as above with the hybrid key, W64 full, w = 6, in the same run
     - 1.3 x NTT bound, at most 19,968 cycles
     - 18,749 cycles. Busy counters of the run: lanes 16,512, butterflies 15,360, transform engine 16,129,
       element-wise 2,377, key port 16,979, conversion 13,031, key generator 15,656
     - ``make perf-klss-w64``
   * - hoist and four hrot with different keys (k = 5, 25, 125, 2N - 1), N = 2^12, 6 Q, 2 P, dnum 3, g = 3, w = 6, 200 cycles of latency, evaluation input, W64 full, from the hoist's issue to the last retirement
     - 1.3 x (9,216 + 4 x 12,288), at most 75,878 cycles
     - 63,512 cycles. Starts 15,482, 25,670, 25,677, 25,684 and 41,372, retirements 25,671, 41,373, 54,221, 67,086 and 78,994 (the four hrot retire about 12,850 cycles apart, the time of one streamed half on the key port). Busy counters of the run: lanes 37,248, butterflies 33,792, transform engine 36,474, element-wise 10,405, key port 52,652, conversion 39,945, automorphism 17,159, key generator 50,724. Four auto of the same shape take 77,188 cycles from the first start to the last retirement (no target)
     - ``make perf-hoist-w64`` (``make test-hoist-w64-test_hoist_target``)
   * - one hrot alone, same shape
     - 1.3 x 12,288, at most 15,974 cycles
     - 14,752 cycles from start to retirement
     - ``make perf-hoist-w64``
   * - ksw as above, evaluation-domain source, W64 full, g = 3, w = g' = 3 (design review KS1)
     - 1.3 x NTT bound, at most 19,968 cycles
     - 24,566 cycles on the RTL of 9a20025, missed by 4,598 (K21); 24,564 before the two set-up cycles of ksw and auto, 24,753 with three conversion buffers before the lane queues and the transform tile issue were merged, 25,364 with two conversion buffers; lanes 16,512, butterflies 15,360, transform engine 16,643, element-wise 2,089, key port 23,162, conversion 10,944, key generator 22,537
     - ``make test-perf-w64-test_ksw_window_g``, part of ``make perf-ksw-shapes``
   * - ksw as above, evaluation-domain source, W64 full, g = 1 < d, w = 24 (design review KS2)
     - 1.3 x NTT bound, at most 19,968 cycles
     - 23,288 cycles on the RTL of 9a20025, missed by 3,320 (K21); 23,286 before the two set-up cycles of ksw and auto, 23,516 before the merge of the lane queues and the transform tile issue, 25,607 with two conversion buffers; lanes 16,512, butterflies 15,360, transform engine 16,798, element-wise 1,881, key port 12,711, conversion 15,051, key generator 8,057
     - ``make test-perf-w64-test_ksw_group_1``, part of ``make perf-ksw-shapes``
   * - ksw as above, evaluation-domain source, W64 full, g = 2 < d, w = 24 (design review KS2)
     - 1.3 x NTT bound, at most 19,968 cycles
     - 21,004 cycles on the RTL of 9a20025, missed by 1,036 (K21); 21,002 before the two set-up cycles of ksw and auto, 21,199 before the merge of the lane queues and the transform tile issue, 22,148 with two conversion buffers; lanes 16,512, butterflies 15,360, transform engine 16,536, element-wise 2,058, key port 12,711, conversion 13,894, key generator 8,047
     - ``make test-perf-w64-test_ksw_group_2``, part of ``make perf-ksw-shapes``
   * - ksw as above, evaluation-domain source, W32 full, w = 24
     - reported
     - 11,573 cycles before the two constant slots, not run again for this release, against an NTT bound of 7,680 (128 lanes); lanes 8,256, transform engine 9,452, key port 6,567, conversion 6,685, key generator 4,945
     - ``make perf-ksw-w32``
   * - ksw of an evaluation-domain source, layout builds, N = 2^10, l = 3, dnum 3, g = 1, w = 1
     - reported
     - W64 layout 29,745 cycles (l = 3, k = 1, butterfly cycles 12,800), W32 layout 32,726 (l = 3, k = 2, butterfly cycles 16,000); with one limb-digit of window each inner product waits for its stream, so both are bound by the key streams
     - ``make perf-ksw-layout``
   * - Key stream on the key port alone, W64 full, 200 cycles of latency, windows of 32 and 8 limb-digits
     - one beat per cycle
     - 1.000 and 1.000 beats per cycle
     - ``make test-dma`` (``test_stream_rate``)
   * - Key generator, accepted bytes per cycle at the worst primes (just above a power of two), first to last row write
     - at least 64
     - W64 full 73.5 (20 bit) and 73.0 (60 bit); W32 full 68.7 and 68.9 (20 and 31 bit); W64 layout 72.1 and 71.5; W32 layout 64.0 and 64.0, with no margin (K18). The lowest of 24 runs over the stream seeds of generators 20 to 31 at both primes (``test_rate_seeds``) is 72.0 (W64 full), 68.1 (W32 full), 70.9 (W64 layout) and 64.0 (W32 layout)
     - ``make test-prng-w64``, ``make test-prng-w32``, ``make test-prng-w64_layout``, ``make test-prng-w32_layout``
   * - Conversion passes back to back, three identical passes handed over in a row, W64 full, N = 2^12: extension of 2 primes to 6 and of 6 to 2, lift of 7, t/q step of 4 to 2, digit of c = 2
     - 64 products per cycle (768, 768, 448, 896 and 512 term cycles)
     - 768, 768, 448, 896 and 512 cycles between done pulses, each equal to its term cycles (778.5, 810.5, 458.5, 896 and 650.5 with two y buffers); one pass alone 819, 827, 487, 955 and 563. By the stage counters of the unit testbench the terms of the three digit passes issued in 1,536 of 1,586 busy cycles, the other 50 being the fill and drain of the stream
     - ``make perf-bconv-w64``
   * - Conversion passes back to back, W64 layout and W32 layout
     - 64 products per cycle
     - 6,144, 6,144, 3,584, 7,168 and 4,096 on both, each equal to its term cycles (W32 layout digit 4,864 with two y buffers; W64 layout not run back to back before)
     - ``make test-bconv-w64_layout``, ``make test-bconv-w32_layout``
   * - Inner-product pass of one limb, 3 digits, N = 2^12, without and with partial sums
     - about 2 cycles per row read
     - W64 full 635 and 772 cycles (576 and 704 read cycles), W32 full 334 and 402 (288 and 352)
     - ``make perf-bconv-w64``, ``make perf-bconv-w32``
   * - Automorphism of one limb, cycles per limb in a stream of limbs
     - a few passes over the limb's rows
     - 2 x rows + about 1 (one row read and one row write per row), for example 1,025.2 at N = 2^16 in W64 full (512 rows)
     - ``make perf-auto-w64``, ``make perf-auto-w32``, ``make perf-auto-w64_layout``, ``make perf-auto-w32_layout``
   * - Exactness over 10^5 coefficients per parameter set and command, Table 1 sets to N = 2^16, both builds
     - exact outside the guard band
     - met on all ten sets on the conversion path, 100,352 coefficients per set and command, none wrong outside the band and none inside it beyond the off-by-one (section `Exactness results`_)
     - ``make test-exact-count``, one set by ``make test-exact-count-<build>-<set>``
   * - Exactness of modup int and tqscale int over 10^5 coefficients per parameter set and command, Table 1 sets with their P primes as A, both builds
     - equal to the formula, c' within x_c and x_c + Q_l, tqscale int within round(t X / Q) - L and round(t X / Q)
     - met on all ten sets, 100,352 coefficients per set and command, none different from the formula and none outside the bounds, on the RTL of the integer passes before it reached main (section `Exactness results`_)
     - ``make test-exact-count-<build>-<set>``
   * - Exactness of composite rescale over 10^5 coefficients per parameter set, d = 2 and d = l - 1, W64 Table 1 sets
     - exact, no guard band
     - met on the four sets of N = 2^13 to 2^16, 100,352 coefficients per set and command, none wrong, and not run on the N = 2^12 set, whose two Q primes allow neither (section `Exactness results`_)
     - ``make test-exact-count-w64_exact-<set>``
   * - Exactness over 3,072 coefficients per command, Table 1 set of N = 2^12, W64 and W32 exactness configurations
     - exact outside the guard band
     - exact, 0 wrong outside the band, 8 to 10 inside it (modup, moddown, tqscale), 0 for rescale
     - ``make test-exact-ci``

Each ksw figure is of the primes and key that its make target uses. Other primes and keys move a figure by a few
tens of cycles.

Synthesis results
-----------------

Synthesis is run at the ASAP7 slow corner against the 2,778 ps clock of ``syn/rp_clock.sdc``, by one script for
every run. A module with type parameters or a choice of build is synthesized through its wrapper in
``syn/wrappers``. ``make synth-units-all`` takes every unit of both full-size builds one at a time, and
``make synth-layout`` takes the two layout-size builds as whole tops. The full-size builds are synthesized unit
by unit only, because rp_bconv at W64 full alone ran out of the 13 GB that one run may take on the shared
machine (K14), so a whole full-size top cannot fit in it. rp_bconv at full size is synthesized by its parts
instead (``make synth-bconv-parts``): one conversion column, of which the array holds one for each lane, and
``rp_bconv_ctrl``, which holds everything else, the result rows of ``rp_bconv_result`` among it.

The synthesized netlist leaves the nets to data pins of registers and macros unbuffered, for layout to buffer.
The first slack of each run is therefore the synthesis estimate of the layout, with those buffers, wires and
the clock tree. The second is static timing of the bare netlist, in which such a net drives all its pins from
one minimum-size cell (K8). Synthesis trades spare time for area, so estimate slacks of a few picoseconds are
normal. Areas are in um^2 and include the RAM macros. Wall time and peak memory are those of the synthesis
step, with one thread on the shared machine at a load of 7 to 11 on its 8 cores.

The runs are given in the following table, each with the commit of the RTL it ran on. The worst path is the
bare-netlist path that misses the clock by most, from its start point to its end point.

By its parts, rp_bconv comes to about 6.2 million cells at W64 full (64 columns and the control) and 4.3
million at W32 full (128 columns). Every row ran with the port constraints and RAM mapping of this release (K35).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (RAM macros, their area)
     - Slack, estimate / bare
     - Worst bare path
     - Wall time, peak memory
     - Make target
     - Commit
   * - rp_csr, W64 full
     - 11,703 (3,115 flip-flops)
     - 3,601 (8 macros, 1,835)
     - +233 / +194 ps
     - meets the clock
     - 1 s, 0.1 GB
     - ``make synth-csr-w64``
     - ``2b4618d``
   * - rp_csr, W32 full
     - 11,669 (3,115 flip-flops)
     - 3,596 (8 macros, 1,835)
     - +206 / +177 ps
     - meets the clock
     - 1 s, 0.1 GB
     - ``make synth-csr-w32``
     - ``2b4618d``
   * - rp_cmd, W64 full
     - 165,358 (43,866 flip-flops)
     - 34,324 (99 macros, 10,509)
     - +9 / -8,933 ps
     - ``u_cmd.u_queue_lane.u_fifo.read_ptr_q[1]`` to ``u_cmd.u_queue_lane.u_fifo.read_ptr_q[7]``
     - 42 s, 0.6 GB
     - ``make synth-cmd-w64``
     - ``38cc617``
   * - rp_cmd, W32 full
     - 165,534 (43,884 flip-flops)
     - 34,346 (99 macros, 10,509)
     - +19 / -8,400 ps
     - ``u_cmd.u_queue_lane.u_fifo.write_ptr_q[0]`` to ``u_cmd.u_queue_lane.u_fifo.write_ptr_q[8]``
     - 14 s, 0.6 GB
     - ``make synth-cmd-w32``
     - ``38cc617``
   * - rp_lane_ctrl, W64 full
     - 19,299 (715 flip-flops)
     - 2,292
     - +47 / -145 ps
     - ``u_ctrl.head_q[0]`` to ``ew_uop_o[39]``
     - 3 s, 0.3 GB
     - ``make synth-lane_ctrl-w64``
     - ``a9b8cd2``
   * - rp_lane_ctrl, W32 full
     - 19,299 (715 flip-flops)
     - 2,292
     - +47 / -145 ps
     - ``u_ctrl.head_q[0]`` to ``ew_uop_o[39]``
     - 4 s, 0.3 GB
     - ``make synth-lane_ctrl-w32``
     - ``a9b8cd2``
   * - rp_lane, W64 full
     - 3,727,842 (283,546 flip-flops)
     - 470,154 (24 macros, 5,504)
     - +58 / -411 ps
     - ``u_lane.g_lane[55].u_slice.u_first.total_sum_low_q[58]`` to ``u_lane.g_lane[55].u_slice.u_second.xy_sum_q[63]``
     - 13.3 min, 10.8 GB
     - ``make synth-lane-w64``
     - ``2b4618d``
   * - rp_lane, W32 full
     - 2,227,166 (273,275 flip-flops)
     - 288,185 (48 macros, 3,956)
     - +6 / -541 ps
     - ``u_lane.g_lane[17].u_slice.twiddle_q[82]`` to ``u_lane.g_lane[17].u_slice.u_second.xy_sum_q[47]``
     - 6.9 min, 6.0 GB
     - ``make synth-lane-w32``
     - ``2b4618d``
   * - rp_ew, W64 full
     - 27,051 (1,364 flip-flops)
     - 61,961 (720 macros, 59,337)
     - +28 / -53,184 ps
     - ``u_ew.read_pipe_q[3][6]`` to ``u_ew.g_operand[2].g_half[0].u_ram macro waddr_in[1]``
     - 6 s, 0.4 GB
     - ``make synth-ew-w64``
     - ``2b4618d``
   * - rp_ew, W32 full
     - 26,692 (1,204 flip-flops)
     - 61,893 (720 macros, 59,337)
     - +34 / -53,183 ps
     - ``u_ew.read_pipe_q[3][6]`` to ``u_ew.g_operand[2].g_half[0].u_ram macro waddr_in[1]``
     - 5 s, 0.4 GB
     - ``make synth-ew-w32``
     - ``2b4618d``
   * - rp_ntt with rp_twf, W64 full
     - 979,643 (111,059 flip-flops)
     - 486,513 (1856 macros, 369,212)
     - +2 / -5,174 ps
     - ``u_ntt.u_twf.a_written_q[2]`` to ``u_ntt.u_twf.g_a_ram[0].u_a_ram macro raddr_in[5]``
     - 3.4 min, 3.1 GB
     - ``make synth-ntt-w64``
     - ``8f3bef9``
   * - rp_ntt with rp_twf, W32 full
     - 960,896 (127,166 flip-flops)
     - 346,135 (1632 macros, 228,521)
     - +10 / -4,032 ps
     - ``u_ntt.u_twf.chain_prime_q[4]`` to ``u_ntt.u_twf.u_const.g_const[0].u_const_ram macro raddr_in[4]``
     - 2.9 min, 3.0 GB
     - ``make synth-ntt-w32``
     - ``8f3bef9``
   * - rp_twf, W64 full
     - 579,135 (44,955 flip-flops)
     - 408,828 (1472 macros, 337,565)
     - +7 / -5,467 ps
     - ``u_twf.a_written_q[3]`` to ``u_twf.g_a_ram[0].u_a_ram macro raddr_in[5]``
     - 1.9 min, 2.1 GB
     - ``make synth-twf-w64``
     - ``8f3bef9``
   * - rp_twf, W32 full
     - 533,902 (61,040 flip-flops)
     - 266,062 (1248 macros, 196,874)
     - +2 / -5,137 ps
     - ``u_twf.a_written_q[2]`` to ``u_twf.g_a_ram[0].u_a_ram macro raddr_in[4]``
     - 1.7 min, 2.0 GB
     - ``make synth-twf-w32``
     - ``8f3bef9``
   * - rp_spad, W64 full
     - 244,726 (27,097 flip-flops)
     - 3,460,311 (1024 macros, 3,434,350)
     - +47 / -120 ps
     - ``req_i[27089]`` to ``rsp_o[40994]``
     - 16 s, 0.9 GB
     - ``make synth-spad-w64``
     - ``2b4618d``
   * - rp_spad, W32 full
     - 244,726 (27,097 flip-flops)
     - 3,460,311 (1024 macros, 3,434,350)
     - +47 / -120 ps
     - ``req_i[27089]`` to ``rsp_o[40994]``
     - 16 s, 0.9 GB
     - ``make synth-spad-w32``
     - ``2b4618d``
   * - rp_dma, W64 full
     - 373,501 (38,998 flip-flops)
     - 98,323 (512 macros, 61,000)
     - +2 / -17,144 ps
     - ``u_dma.u_ct.g_store.u_store.p_valid_q`` to ``u_dma.u_ct.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - 66 s, 1.1 GB
     - ``make synth-dma-w64``
     - ``2b4618d``
   * - rp_dma, W32 full
     - 372,541 (38,957 flip-flops)
     - 98,239 (512 macros, 61,000)
     - +27 / -17,144 ps
     - ``u_dma.u_ct.g_store.u_store.p_valid_q`` to ``u_dma.u_ct.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - 66 s, 1.1 GB
     - ``make synth-dma-w32``
     - ``2b4618d``
   * - rp_dma_port, W64 full
     - 270,584 (26,504 flip-flops)
     - 57,829 (384 macros, 31,647)
     - +112 / -17,043 ps
     - ``u_port.g_store.u_store.p_valid_q`` to ``u_port.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - 37 s, 0.8 GB
     - ``make synth-dma_port-w64``
     - ``2b4618d``
   * - rp_dma_port, W32 full
     - 270,510 (26,482 flip-flops)
     - 57,847 (384 macros, 31,647)
     - +27 / -17,043 ps
     - ``u_port.g_store.u_store.p_valid_q`` to ``u_port.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - 36 s, 0.8 GB
     - ``make synth-dma_port-w32``
     - ``2b4618d``
   * - rp_scale, W64 full
     - 45,911 (848 flip-flops)
     - 213,214 (912 macros, 209,143)
     - +3 / -90,645 ps
     - ``u_scale.u_store.est_wdata_q[127]`` to ``u_scale.u_store.u_est macro wdata_in[63]``
     - 13 s, 0.5 GB
     - ``make synth-scale-w64``
     - ``2b4618d``
   * - rp_scale, W32 full
     - 36,321 (841 flip-flops)
     - 111,995 (1264 macros, 108,871)
     - +2 / -127,087 ps
     - ``u_scale.u_store.est_wdata_q[95]`` to ``u_scale.u_store.u_est macro wdata_in[31]``
     - 23 s, 0.5 GB
     - ``make synth-scale-w32``
     - ``2b4618d``
   * - rp_bconv whole, W64 full
     - not reached
     - 
     - 
     - stopped, out of memory at its limit of 13 GB (K14)
     - 5.5 min, 11.1 GB
     - ``make synth-bconv-w64``
     - recorded before ``29a66b5``
   * - rp_bconv whole, W32 full
     - not run
     - 
     - 
     - not run: the one run allowed past 9 GB went to W64, which ran out of memory (K14)
     - 
     - ``make synth-bconv-w32``
     - recorded before ``29a66b5``
   * - rp_bconv_col, one column of 64 (W64) or 128 (W32), W64 full
     - 96,494 (7,699 flip-flops)
     - 12,286
     - +3 / -238 ps
     - ``front_i[170]`` to ``u_column.u_y_mul.xy_sum_q[93]``
     - 25 s, 0.4 GB
     - ``make synth-bconv_col-w64``
     - ``a9b8cd2``
   * - rp_bconv_col, one column of 64 (W64) or 128 (W32), W32 full
     - 33,977 (4,069 flip-flops)
     - 4,469
     - +7 / -268 ps
     - ``u_column.u_red.u_t_add.g_stage[1].sum_q[2]`` to ``u_column.u_red.u_first.m_sum_q[30]``
     - 7 s, 0.2 GB
     - ``make synth-bconv_col-w32``
     - ``a9b8cd2``
   * - rp_bconv_ctrl, rp_bconv without its columns, with rp_bconv_result, W64 full
     - 71,436 (18,451 flip-flops)
     - 157,374 (756 macros, 146,925)
     - +181 / -87,769 ps
     - ``u_ctrl.u_term.high_q`` to ``u_ctrl.u_front.block_q[23]``
     - 21 s with two threads, 0.6 GB
     - ``make synth-bconv_ctrl-w64``
     - ``ac6e402``
   * - rp_bconv_ctrl, rp_bconv without its columns, with rp_bconv_result, W32 full
     - 68,501 (17,245 flip-flops)
     - 156,830 (756 macros, 146,925)
     - +174 / -93,023 ps
     - ``u_ctrl.u_term.high_q`` to ``u_ctrl.u_front.block_q[89]``
     - 20 s with two threads, 0.6 GB
     - ``make synth-bconv_ctrl-w32``
     - ``ac6e402``
   * - rp_bconv_result, the result rows inside rp_bconv_ctrl, W64 full
     - 243 (14 flip-flops)
     - 14,844 (180 macros, 14,834)
     - +1308 / -11,994 ps
     - ``high_i`` to ``u_result.ready_q[4]``
     - 1 s, 0.1 GB
     - ``make synth-bconv_result-w64``
     - ``a9b8cd2``
   * - rp_bconv_result, the result rows inside rp_bconv_ctrl, W32 full
     - 243 (14 flip-flops)
     - 14,844 (180 macros, 14,834)
     - +1308 / -11,994 ps
     - ``high_i`` to ``u_result.ready_q[4]``
     - 1 s, 0.1 GB
     - ``make synth-bconv_result-w32``
     - ``a9b8cd2``
   * - rp_auto, W64 full
     - 106,754 (10,256 flip-flops)
     - 26,457 (184 macros, 15,164)
     - +271 / -1,048 ps
     - ``u_auto.g_slice[0].write_copy_q`` to ``u_auto.g_slice[0].fill_copy_q[2]``
     - 11 s, 0.4 GB
     - ``make synth-auto-w64``
     - ``2b4618d``
   * - rp_auto, W32 full
     - 121,695 (11,654 flip-flops)
     - 28,104 (184 macros, 15,164)
     - +31 / -1,052 ps
     - ``u_auto.g_slice[0].write_copy_q`` to ``u_auto.g_slice[0].fill_copy_q[2]``
     - 13 s, 0.4 GB
     - ``make synth-auto-w32``
     - ``2b4618d``
   * - rp_prng, W64 full
     - 614,859 (154,207 flip-flops)
     - 93,740 (8 macros, 1,835)
     - +2 / +48 ps
     - meets the clock
     - 1.7 min, 1.8 GB
     - ``make synth-prng-w64``
     - ``a9b8cd2``
   * - rp_prng, W32 full
     - 726,957 (153,491 flip-flops)
     - 101,040 (16 macros, 1,319)
     - +7 / -639 ps
     - ``u_prng.u_seq.u_walk.position_q[1]`` to ``u_prng.u_seq.u_prime macro raddr_in[4]``
     - 72 s, 1.9 GB
     - ``make synth-prng-w32``
     - ``bc34eb4``, RTL changed since

The layout-size tops synthesized as whole tops on the RTL of this release, with every unit, are given in the
following table. The runs were made with two threads (W64 layout on the release merge with one), by
``make synth-<build>`` or by the rule of the gate-level test, which writes the same netlist. The wall time and
peak memory are those of the synthesizer alone.

.. list-table::
   :header-rows: 1

   * - Module, RTL
     - Cells
     - Area (RAM macros)
     - Slack, estimate / bare
     - Worst bare path
     - Wall time, peak memory
     - Make target
   * - rp_top_w32_layout, release merge 7f3d9a8
     - 1,540,225 (341,802 flip-flops)
     - 429,396 (957 macros)
     - +3 / -7,420 ps
     - ``u_top.u_scale.u_store.wdata_q[31]`` to the write data of a macro of ``u_mac``
     - 190 s, 4.4 GB
     - ``make synth-w32_layout``
   * - rp_top_w32_layout, 29a66b5
     - 1,500,664 (339,170 flip-flops)
     - 422,992 (931 macros)
     - +8 / -9,595 ps
     - ``u_top.u_scale.u_store.wdata_q[14]`` to ``u_top.u_scale.u_store.u_dst_prime`` (register array)
     - 177 s, 4.6 GB
     - ``make synth-w32_layout``
   * - rp_top_w64_layout, release merge 7f3d9a8 (one thread)
     - 2,214,432 (341,420 flip-flops)
     - 552,509 (1,034 macros)
     - +52 / -5,684 ps
     - ``u_top.u_scale.u_store.wdata_q[63]`` to the write data of a macro of ``u_aux``
     - 420 s, 6.5 GB
     - ``make synth-w64_layout``
   * - rp_top_w64_layout, 29a66b5
     - 2,208,752 (338,090 flip-flops)
     - 547,955 (996 macros)
     - +20 / -5,684 ps
     - ``u_top.u_scale.u_store.wdata_q[63]`` to the write data of a macro of ``u_aux``
     - 296 s, 7.2 GB
     - ``make synth-w64_layout``

The whole layout-size tops of earlier releases are given in the following table. The rows marked "without
conversion" were run before rp_bconv and rp_scale joined the top level.

.. list-table::
   :header-rows: 1

   * - Module
     - Slack, estimate / bare
     - Cells
     - Flip-flops
     - RAM macros (area)
     - Area
     - Make target
   * - rp_top_w32_layout, every unit, previous release (17.8 min, 3.9 GB)
     - +9 / -798 ps
     - 1,482,622
     - 336,335
     - 753 (186,150 um^2)
     - 397,280 um^2
     - ``make synth-w32_layout``
   * - rp_top_w64_layout, every unit, before the DMA, multiplier and automorphism changes of the previous release
     - +37 ps / not timed
     - 2,576,494
     - 337,534
     - not recorded
     - 536,788 um^2
     - ``make synth-w64_layout``
   * - rp_top_w32_layout, every unit, before the DMA, multiplier and automorphism changes of the previous release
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

The nets that drove the RAM macros of a whole buffer or table from one cell were split in this release. The
load buffer of rp_dma_load, the local transform buffers of rp_ntt and the twiddle seed table of rp_twf_const are
now built of RAM parts or banks, and each keeps its own registered copies of the slot flags, the stall or the
address, loaded together with the register that they copy. The copies carry ``(* keep *)``, because synthesis
merges registers of equal value otherwise. The cycle timing of every unit is unchanged. The nets before and
after the change are compared in the following table, W64 full. The figures before the change of the
buffers are those of the results of the previous release; those of the seed table were measured on the same
source apart from the change.

.. list-table::
   :header-rows: 1

   * - Net
     - Macro pins, before and after
     - Bare slack, before and after
     - Make target
   * - rp_dma_load, buffer read enables and addresses behind the scratchpad grant
     - 192 and 6
     - -18,587 ps (whole rp_dma) and +517 ps (worst path from the grant)
     - ``make synth-dma-w64``, ``make synth-unit-rp_dma_load``
   * - rp_ntt_buf, read and write enables of a tile slot
     - 180 and 6
     - -20,689 ps (whole rp_ntt) and +140 ps (worst path into the buffer macros)
     - ``make synth-ntt-w64``
   * - rp_twf_const, read and write address of a seed bank
     - 32 and 8
     - -700 ps and +948 ps (worst path into the table macros, rp_ntt with rp_twf)
     - ``make synth-ntt-w64``

The DMA load path from ``fill_beat_q`` to ``err_q`` of the earlier whole-top runs was removed before this
release (the table entry of a filling slot is looked up ahead of its first beat) and does not appear in the
current netlists. The load buffer has 192 macros before and after its split, the transform buffers 96 macros a
bank in place of 90 (24 more per unit, 1,968 um^2), and the seed table the same 128 macros in 16 banks in
place of 4 (about 900 more flip-flops).

The paths that miss the clock in the bare netlists of the full-size units of the first table are listed in the
following table, worst first, with the largest fanout on each path. A fanout of some hundreds is a single net
that drives the pins of many macros or registers from one cell, which layout buffers. The others are logic
paths of minimum-size cells whose buffer trees and sizing synthesis leaves to layout, as in the lane slice
(K8).

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Bare slack
     - Largest fanout on the path
     - Make target
   * - rp_scale, W32 full
     - ``u_scale.u_store.est_wdata_q[95]``
     - ``u_scale.u_store.u_est macro wdata_in[31]``
     - -127,087 ps
     - 1248
     - ``make synth-scale-w32``
   * - rp_bconv_ctrl, W32 full
     - ``u_ctrl.u_term.high_q``
     - ``u_ctrl.u_front.block_q[89]``
     - -93,023 ps
     - 581
     - ``make synth-bconv_ctrl-w32``
   * - rp_scale, W64 full
     - ``u_scale.u_store.est_wdata_q[127]``
     - ``u_scale.u_store.u_est macro wdata_in[63]``
     - -90,645 ps
     - 896
     - ``make synth-scale-w64``
   * - rp_bconv_ctrl, W64 full
     - ``u_ctrl.u_term.high_q``
     - ``u_ctrl.u_front.block_q[23]``
     - -87,769 ps
     - 582
     - ``make synth-bconv_ctrl-w64``
   * - rp_ew, W64 full
     - ``u_ew.read_pipe_q[3][6]``
     - ``u_ew.g_operand[2].g_half[0].u_ram macro waddr_in[1]``
     - -53,184 ps
     - 540
     - ``make synth-ew-w64``
   * - rp_ew, W32 full
     - ``u_ew.read_pipe_q[3][6]``
     - ``u_ew.g_operand[2].g_half[0].u_ram macro waddr_in[1]``
     - -53,183 ps
     - 540
     - ``make synth-ew-w32``
   * - rp_dma, W64 full
     - ``u_dma.u_ct.g_store.u_store.p_valid_q``
     - ``u_dma.u_ct.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - -17,144 ps
     - 192
     - ``make synth-dma-w64``
   * - rp_dma, W32 full
     - ``u_dma.u_ct.g_store.u_store.p_valid_q``
     - ``u_dma.u_ct.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - -17,144 ps
     - 192
     - ``make synth-dma-w32``
   * - rp_dma_port, W32 full
     - ``u_port.g_store.u_store.p_valid_q``
     - ``u_port.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - -17,043 ps
     - 192
     - ``make synth-dma_port-w32``
   * - rp_dma_port, W64 full
     - ``u_port.g_store.u_store.p_valid_q``
     - ``u_port.g_store.u_store.u_buffer.g_column[0].u_ram macro wen_in``
     - -17,043 ps
     - 192
     - ``make synth-dma_port-w64``
   * - rp_bconv_result, W32 full
     - ``high_i``
     - ``u_result.ready_q[4]``
     - -11,994 ps
     - 93
     - ``make synth-bconv_result-w32``
   * - rp_bconv_result, W64 full
     - ``high_i``
     - ``u_result.ready_q[4]``
     - -11,994 ps
     - 93
     - ``make synth-bconv_result-w64``
   * - rp_cmd, W64 full
     - ``u_cmd.u_queue_lane.u_fifo.read_ptr_q[1]``
     - ``u_cmd.u_queue_lane.u_fifo.read_ptr_q[7]``
     - -8,933 ps
     - 67
     - ``make synth-cmd-w64``
   * - rp_cmd, W32 full
     - ``u_cmd.u_queue_lane.u_fifo.write_ptr_q[0]``
     - ``u_cmd.u_queue_lane.u_fifo.write_ptr_q[8]``
     - -8,400 ps
     - 67
     - ``make synth-cmd-w32``
   * - rp_twf, W64 full
     - ``u_twf.a_written_q[3]``
     - ``u_twf.g_a_ram[0].u_a_ram macro raddr_in[5]``
     - -5,467 ps
     - 150
     - ``make synth-twf-w64``
   * - rp_ntt with rp_twf, W64 full
     - ``u_ntt.u_twf.a_written_q[2]``
     - ``u_ntt.u_twf.g_a_ram[0].u_a_ram macro raddr_in[5]``
     - -5,174 ps
     - 41
     - ``make synth-ntt-w64``
   * - rp_twf, W32 full
     - ``u_twf.a_written_q[2]``
     - ``u_twf.g_a_ram[0].u_a_ram macro raddr_in[4]``
     - -5,137 ps
     - 37
     - ``make synth-twf-w32``
   * - rp_ntt with rp_twf, W32 full
     - ``u_ntt.u_twf.chain_prime_q[4]``
     - ``u_ntt.u_twf.u_const.g_const[0].u_const_ram macro raddr_in[4]``
     - -4,032 ps
     - 64
     - ``make synth-ntt-w32``
   * - rp_auto, W32 full
     - ``u_auto.g_slice[0].write_copy_q``
     - ``u_auto.g_slice[0].fill_copy_q[2]``
     - -1,052 ps
     - 26
     - ``make synth-auto-w32``
   * - rp_auto, W64 full
     - ``u_auto.g_slice[0].write_copy_q``
     - ``u_auto.g_slice[0].fill_copy_q[2]``
     - -1,048 ps
     - 26
     - ``make synth-auto-w64``
   * - rp_prng, W32 full
     - ``u_prng.u_seq.u_walk.position_q[1]``
     - ``u_prng.u_seq.u_prime macro raddr_in[4]``
     - -639 ps
     - 16
     - ``make synth-prng-w32``
   * - rp_lane, W32 full
     - ``u_lane.g_lane[17].u_slice.twiddle_q[82]``
     - ``u_lane.g_lane[17].u_slice.u_second.xy_sum_q[47]``
     - -541 ps
     - 21
     - ``make synth-lane-w32``
   * - rp_lane, W64 full
     - ``u_lane.g_lane[55].u_slice.u_first.total_sum_low_q[58]``
     - ``u_lane.g_lane[55].u_slice.u_second.xy_sum_q[63]``
     - -411 ps
     - 45
     - ``make synth-lane-w64``
   * - rp_bconv_col, W32 full
     - ``u_column.u_red.u_t_add.g_stage[1].sum_q[2]``
     - ``u_column.u_red.u_first.m_sum_q[30]``
     - -268 ps
     - 30
     - ``make synth-bconv_col-w32``
   * - rp_bconv_col, W64 full
     - ``front_i[170]``
     - ``u_column.u_y_mul.xy_sum_q[93]``
     - -238 ps
     - 60
     - ``make synth-bconv_col-w64``
   * - rp_lane_ctrl, W32 full
     - ``u_ctrl.head_q[0]``
     - ``ew_uop_o[39]``
     - -145 ps
     - 111
     - ``make synth-lane_ctrl-w32``
   * - rp_lane_ctrl, W64 full
     - ``u_ctrl.head_q[0]``
     - ``ew_uop_o[39]``
     - -145 ps
     - 111
     - ``make synth-lane_ctrl-w64``
   * - rp_spad, W32 full
     - ``req_i[27089]``
     - ``rsp_o[40994]``
     - -120 ps
     - 345
     - ``make synth-spad-w32``
   * - rp_spad, W64 full
     - ``req_i[27089]``
     - ``rsp_o[40994]``
     - -120 ps
     - 345
     - ``make synth-spad-w64``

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
     - +23 ps
     - 754,366 cells, 66,839 flops, 105,884 um^2, with three y, key and v buffers; bare netlist -5,156 ps on the high bit of the front control word that selects the v register a lift writes in every column, one inverter of fanout 47 (K8). On the RTL before the third buffer the same run gave +7 ps, 752,780 cells and 65,613 flops, and -2,131 ps bare on the scratchpad grant net
     - ``make synth-bconv-w64_layout``
   * - rp_bconv_col, W64, one column
     - +3 ps
     - 96,494 cells, 7,699 flops, 12,286 um^2, with the v registers of three buffers; the latest path is the MAC multiplier into the target sum; bare netlist -238 ps from a control input port, which is a register inside rp_bconv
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

After the change the bare netlist of rp_ntt at W64 full missed the clock first on the enables of the local
transform buffers, which reached 180 macro pins each, and the address of the constant and seed tables of
rp_twf_const reached 144 (K8). Both were split in a later change, described above.

Exactness results
-----------------

The exactness count runs on the conversion path from files, as described in the verification plan: the
path of ``dv/unit/exact/tb_exact.sv`` (``rp_scale``, ``rp_bconv``, ``rp_lane_ctrl``, ``rp_ew`` and ``rp_lane``
of the exactness configurations, ``CFG_SEL`` 4 for W64 and 5 for W32, 8 lanes, full prime lists, N = 2^10)
with its scratchpad model, driven by ``dv/unit/exact/tb_exact_file.sv`` as a compiled Verilator program. The
inputs are written by ``dv/scripts/exact_gen.py`` and every output is checked by
``dv/scripts/exact_check.py`` against CRT reconstruction and round() in Python integers, with the guard band of
the interface specification. Each command runs 98 polynomials of 1,024 coefficients (100,352), the first with
the directed inputs, with grant stalls on 10% of cycles from seed 1.

The count of this release ran on commit ``f88d442``, the exactness branch with the final RTL of main
(``7f3d9a8``) merged in, through ``make test-exact-count COUNT_JOBS=3``. Its runs took 21 minutes of wall
time from 02:52 to 03:13, three at a time, at a machine load of 6.4 to 10.3. Every one of the 35 rows passed.
Each set and command reached 100,352 coefficients with none wrong outside the guard band and none inside it
beyond the off-by-one. The 45.1 million simulated cycles took 3,534 s of program time, 2,362 s for the W64
sets at 5,890 to 8,420 cycles per second and 1,173 s for the W32 sets at 19,840 to 29,060.

A first count ran on commit ``b8e162a``, whose RTL is that of ``29a66b5``, one set after the other on one
core from 00:59 to 01:53, through ``make test-exact-count-<build>-<set>`` for each set. It also passed all 35
rows with the same counts inside the band, in 45.1 million cycles and 2,770 s of program time, at 7,950 to
9,660 cycles per second on W64 and 30,720 to 35,530 on W32 at a load of 4.8 to 13.9.

The composite rescale rows (``rescale_2`` with d = 2 and ``rescale_d`` with d = l - 1) ran later on commit
``f7c3c3d``, whose RTL is that of ``026b3ae``, through ``make -j3 test-exact-count-w64_exact-16
test-exact-count-w64_exact-15 test-exact-count-w64_exact-14 test-exact-count-w64_exact-13``. The runs took
43 minutes of wall time from 23:21 to 00:04, three at a time, at a machine load of 1.5 to 4.2. Both commands
passed on the four sets with 100,352 coefficients each and none wrong. They took 23.3 million cycles and
3,076 s of program time at 6,190 to 8,100 cycles per second, and the longest (d = 29 at N = 2^16) took
14.8 million cycles and 1,943 s. The W64 N = 2^12 set has two Q primes, so ``make test-exact-count-w64_exact-12``
and ``make test-exact-count-ci`` list both commands as not run with the reason given in the table. The same
targets ran the other six commands of the five W64 sets again on that commit, the int forms included. Every
one passed with the counts of its row in this table or the int table below and with cycles within 700 of its
figure, and those rows keep the figures of their earlier runs. The W32 sets were not rerun.

The counts are given in the following table, one row per set and command. A coefficient inside the guard
band may be off by one, and the column gives how many were, of those inside the band. The cycles are those
of the path from the first command to the end of the run. The cycles per second divide every simulated
cycle, the 8,197 cycles of reset and table broadcast included, by the wall time of the program, file reads
and writes included. The load is the 1, 5 and 15-minute load average of the machine (8 cores) at the start of
the run.

.. list-table::
   :header-rows: 1

   * - Build, Table 1 set, Q + P primes
     - Command
     - Coefficients checked
     - Wrong outside the band
     - Off by one inside it
     - Cycles
     - Cycles per second (load)
     - Result
     - Make target
   * - W64, 2^12, 2 + 4
     - modup
     - 100,352
     - 0
     - 3 of 12
     - 156,490
     - 8,416 (load 9.87 9.44 8.00)
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 150,258
     - 7,804 (load 9.55 9.39 8.02)
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 18
     - 363,304
     - 7,604 (load 9.55 9.39 8.02)
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - rescale
     - 100,352
     - 0
     - 0 of 0
     - 60,795
     - 8,402 (load 9.55 9.39 8.02)
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - rescale_2, d = 2
     - -
     - -
     - -
     - -
     - -
     - not run, d = 2 needs at least 3 Q primes, the set has 2
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - rescale_d
     - -
     - -
     - -
     - -
     - -
     - not run, d = l - 1 = 1 is the single-prime rescale
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^13, 4 + 4
     - modup
     - 100,352
     - 0
     - 3 of 14
     - 279,787
     - 6,878 (load 10.25 9.27 7.79)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 292,348
     - 7,248 (load 9.75 9.26 7.84)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 20
     - 564,442
     - 7,660 (load 10.33 9.38 7.89)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - rescale
     - 100,352
     - 0
     - 0 of 0
     - 113,162
     - 6,905 (load 10.33 9.38 7.89)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - rescale_2, d = 2
     - 100,352
     - 0
     - 0 of 0
     - 199,398
     - 6,188 (load 3.85 3.27 2.90)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - rescale_d, d = 3
     - 100,352
     - 0
     - 0 of 0
     - 260,293
     - 6,666 (load 3.66 3.26 2.90)
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^14, 8 + 4
     - modup
     - 100,352
     - 0
     - 3 of 12
     - 538,723
     - 6,116 (load 10.25 8.35 7.19)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 14
     - 577,137
     - 5,951 (load 10.21 8.69 7.38)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 20
     - 966,665
     - 6,337 (load 10.14 8.79 7.45)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - rescale
     - 100,352
     - 0
     - 0 of 0
     - 240,973
     - 5,893 (load 10.13 8.81 7.47)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - rescale_2, d = 2
     - 100,352
     - 0
     - 0 of 0
     - 447,936
     - 6,970 (load 2.96 2.63 2.65)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - rescale_d, d = 7
     - 100,352
     - 0
     - 0 of 0
     - 1,023,752
     - 6,999 (load 2.97 2.65 2.65)
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^15, 15 + 4
     - modup
     - 100,352
     - 0
     - 3 of 14
     - 996,770
     - 7,685 (load 6.92 6.58 6.46)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 14
     - 1,075,095
     - 7,572 (load 6.77 6.56 6.46)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 22
     - 1,670,584
     - 6,594 (load 6.44 6.53 6.45)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - rescale
     - 100,352
     - 0
     - 0 of 0
     - 475,294
     - 7,566 (load 8.65 7.06 6.64)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - rescale_2, d = 2
     - 100,352
     - 0
     - 0 of 0
     - 917,497
     - 8,098 (load 3.01 3.12 3.12)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - rescale_d, d = 14
     - 100,352
     - 0
     - 0 of 0
     - 3,648,174
     - 7,983 (load 3.00 3.07 3.09)
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^16, 30 + 4
     - modup
     - 100,352
     - 0
     - 3 of 14
     - 1,982,227
     - 7,123 (load 9.64 9.43 8.08)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 2,142,127
     - 7,184 (load 9.70 9.45 8.10)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 20
     - 3,178,985
     - 7,658 (load 10.23 9.57 8.15)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - rescale
     - 100,352
     - 0
     - 0 of 0
     - 978,119
     - 8,386 (load 9.89 9.81 8.61)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - rescale_2, d = 2
     - 100,352
     - 0
     - 0 of 0
     - 1,922,061
     - 7,049 (load 3.03 3.26 3.14)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - rescale_d, d = 29
     - 100,352
     - 0
     - 0 of 0
     - 14,799,469
     - 7,620 (load 3.47 3.24 2.91)
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W32, 2^12, 4 + 4
     - modup
     - 100,352
     - 0
     - 3 of 12
     - 279,484
     - 29,060 (load 9.68 9.43 8.04)
     - pass
     - ``make test-exact-count-w32_exact-12``
   * - W32, 2^12, 4 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 14
     - 291,872
     - 27,265 (load 9.58 9.41 8.05)
     - pass
     - ``make test-exact-count-w32_exact-12``
   * - W32, 2^12, 4 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 20
     - 563,453
     - 27,226 (load 9.58 9.41 8.05)
     - pass
     - ``make test-exact-count-w32_exact-12``
   * - W32, 2^13, 8 + 4
     - modup
     - 100,352
     - 0
     - 3 of 12
     - 538,508
     - 25,632 (load 10.32 9.44 7.94)
     - pass
     - ``make test-exact-count-w32_exact-13``
   * - W32, 2^13, 8 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 576,528
     - 27,318 (load 10.25 9.47 7.98)
     - pass
     - ``make test-exact-count-w32_exact-13``
   * - W32, 2^13, 8 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 18
     - 965,692
     - 28,383 (load 10.23 9.48 7.99)
     - pass
     - ``make test-exact-count-w32_exact-13``
   * - W32, 2^14, 15 + 4
     - modup
     - 100,352
     - 0
     - 3 of 14
     - 996,643
     - 22,679 (load 10.04 8.98 7.59)
     - pass
     - ``make test-exact-count-w32_exact-14``
   * - W32, 2^14, 15 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 14
     - 1,074,493
     - 22,941 (load 10.03 9.05 7.64)
     - pass
     - ``make test-exact-count-w32_exact-14``
   * - W32, 2^14, 15 + 4
     - tqscale
     - 100,352
     - 0
     - 4 of 22
     - 1,669,626
     - 24,208 (load 10.14 9.14 7.70)
     - pass
     - ``make test-exact-count-w32_exact-14``
   * - W32, 2^15, 29 + 4
     - modup
     - 100,352
     - 0
     - 4 of 14
     - 1,914,814
     - 23,563 (load 8.67 7.14 6.67)
     - pass
     - ``make test-exact-count-w32_exact-15``
   * - W32, 2^15, 29 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 2,070,305
     - 19,836 (load 8.44 7.31 6.75)
     - pass
     - ``make test-exact-count-w32_exact-15``
   * - W32, 2^15, 29 + 4
     - tqscale
     - 100,352
     - 0
     - 5 of 20
     - 3,077,438
     - 20,314 (load 9.87 7.81 6.94)
     - pass
     - ``make test-exact-count-w32_exact-15``
   * - W32, 2^16, 58 + 4
     - modup
     - 100,352
     - 0
     - 4 of 14
     - 3,817,631
     - 24,103 (load 8.25 6.31 6.36)
     - pass
     - ``make test-exact-count-w32_exact-16``
   * - W32, 2^16, 58 + 4
     - moddown
     - 100,352
     - 0
     - 3 of 12
     - 4,133,576
     - 25,033 (load 8.25 6.31 6.36)
     - pass
     - ``make test-exact-count-w32_exact-16``
   * - W32, 2^16, 58 + 4
     - tqscale
     - 100,352
     - 0
     - 5 of 20
     - 5,993,606
     - 26,047 (load 8.63 6.57 6.45)
     - pass
     - ``make test-exact-count-w32_exact-16``

The harness was run once on a copy of the RTL with a planted fault in the quotient estimate
(``make test-exact-count-mutant``). The copy adds one quarter instead of one half before the floor of v* in
``rp_bconv_col.sv``, and the run takes the CI share of the W64 N = 2^12 set (3,072 coefficients per command).
The check reported 737 modup, 794 moddown and 1,278 tqscale coefficients wrong outside the guard band, and
none for rescale, whose lift uses no estimate, so the target passed. It ran on the RTL of ``29a66b5`` and
again on the final RTL of main at commit ``f88d442``, with the same counts both times. It ran a third time on
commit ``f7c3c3d`` with the same counts, and listed both composite rescales as not run, since the set has two
Q primes. The copy lies in the build folder and is never part of the product.

The int forms of modup and tqscale run in the same count (``modup_int`` and ``tqscale_int``), on every set with
its four P primes taken as the auxiliary base A, so that k = 0 and k_a = 4. Each output is checked against the
formula of the interface specification and, apart from it, against the bounds of c' and of the tqscale int
result from CRT-reconstructed integers, as the verification plan describes. These runs were made before the
integer passes reached main, on this testbench merged with the RTL of commits ``3a9fd36`` (rp_bconv) and
``ca0a46b`` (rp_scale and the table reader). The RTL of main differs from it in the order of the look-ahead
channel in the term sequencer, in the side constant of a conversion column, which no longer multiplies an
unrequested constant, and in assertions, and only the CI
share (``make test-exact-count-ci``) was run again on it, with all six commands passing. They ran through
``make test-exact-count-<build>-<set>``, two simulations at a time. The N = 2^15 and 2^16 sets first ran the two
int commands alone, through their run targets (``make exact-count-run-<build>-<set>-<command>``) and the check
of the set. The N = 2^15 sets then passed their whole targets with the same counts and cycles. The rows of the
N = 2^16 sets are those of the int runs alone.

The results are given in the following table, one row per set and command. The shift column gives for modup int
how many results were x_c + Q_l or x_c - Q_l and how many of those came from the directed inputs. No result
can be x_c - Q_l, because c'' is never negative and r is at least -m~/2, so c' is at least -Q_l/2. For tqscale int
it gives the distribution of u = floor(t X / Q) minus the result over the inputs inside the range where the
bound applies (all but the 16 directed inputs from the whole range): the share of each value up to L = 4, and
otherwise the range of u, its mean and the values that hold the middle 95%. The distribution follows the floor
of a sum of L uniform values, as the fast floor predicts, with its mean at (L - 1)/2. The time is the wall time of the simulation program.

.. list-table::
   :header-rows: 1

   * - Build, Table 1 set, Q + A primes
     - Command
     - Coefficients checked
     - Differ from the formula
     - Outside the bound
     - Shift of the result
     - Cycles
     - Time
     - Result
     - Make target
   * - W64, 2^12, 2 + 4
     - modup int, e = 16
     - 100,352
     - 0
     - 0
     - x_c + Q_l 9 (9 directed), x_c - Q_l 0
     - 227,392
     - 36.9 s
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^12, 2 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u = 0: 50.3%, 1: 49.7%
     - 365,175
     - 44.5 s
     - pass
     - ``make test-exact-count-w64_exact-12``
   * - W64, 2^13, 4 + 4
     - modup int, e = 32
     - 100,352
     - 0
     - 0
     - x_c + Q_l 14 (14 directed), x_c - Q_l 0
     - 373,404
     - 46.3 s
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^13, 4 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u = 0: 4.2%, 1: 45.8%, 2: 45.8%, 3: 4.2%
     - 567,150
     - 66.3 s
     - pass
     - ``make test-exact-count-w64_exact-13``
   * - W64, 2^14, 8 + 4
     - modup int, e = 16
     - 100,352
     - 0
     - 0
     - x_c + Q_l 23 (17 directed), x_c - Q_l 0
     - 684,372
     - 111.5 s
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^14, 8 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 7, mean 3.50, 95% in 2 to 5
     - 972,593
     - 127.8 s
     - pass
     - ``make test-exact-count-w64_exact-14``
   * - W64, 2^15, 15 + 4
     - modup int, e = 32
     - 100,352
     - 0
     - 0
     - x_c + Q_l 16 (16 directed), x_c - Q_l 0
     - 1,231,868
     - 153.7 s
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^15, 15 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 14, mean 7.00, 95% in 5 to 9
     - 1,681,120
     - 193.3 s
     - pass
     - ``make test-exact-count-w64_exact-15``
   * - W64, 2^16, 30 + 4
     - modup int, e = 16
     - 100,352
     - 0
     - 0
     - x_c + Q_l 33 (16 directed), x_c - Q_l 0
     - 2,411,183
     - 316.3 s
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W64, 2^16, 30 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 29, mean 14.51, 95% in 11 to 18
     - 3,199,715
     - 398.1 s
     - pass
     - ``make test-exact-count-w64_exact-16``
   * - W32, 2^12, 4 + 4
     - modup int, e = 32
     - 100,352
     - 0
     - 0
     - x_c + Q_l 12 (12 directed), x_c - Q_l 0
     - 373,419
     - 14.9 s
     - pass
     - ``make test-exact-count-w32_exact-12``
   * - W32, 2^12, 4 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u = 0: 4.2%, 1: 45.4%, 2: 46.2%, 3: 4.2%
     - 566,275
     - 23.6 s
     - pass
     - ``make test-exact-count-w32_exact-12``
   * - W32, 2^13, 8 + 4
     - modup int, e = 16
     - 100,352
     - 0
     - 0
     - x_c + Q_l 19 (15 directed), x_c - Q_l 0
     - 683,802
     - 24.5 s
     - pass
     - ``make test-exact-count-w32_exact-13``
   * - W32, 2^13, 8 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 7, mean 3.50, 95% in 2 to 5
     - 971,625
     - 34.0 s
     - pass
     - ``make test-exact-count-w32_exact-13``
   * - W32, 2^14, 15 + 4
     - modup int, e = 32
     - 100,352
     - 0
     - 0
     - x_c + Q_l 13 (13 directed), x_c - Q_l 0
     - 1,232,320
     - 45.5 s
     - pass
     - ``make test-exact-count-w32_exact-14``
   * - W32, 2^14, 15 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 14, mean 7.00, 95% in 5 to 9
     - 1,680,182
     - 56.2 s
     - pass
     - ``make test-exact-count-w32_exact-14``
   * - W32, 2^15, 29 + 4
     - modup int, e = 16
     - 100,352
     - 0
     - 0
     - x_c + Q_l 40 (17 directed), x_c - Q_l 0
     - 2,331,839
     - 75.3 s
     - pass
     - ``make test-exact-count-w32_exact-15``
   * - W32, 2^15, 29 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 28, mean 14.00, 95% in 11 to 17
     - 3,098,246
     - 94.0 s
     - pass
     - ``make test-exact-count-w32_exact-15``
   * - W32, 2^16, 58 + 4
     - modup int, e = 32
     - 100,352
     - 0
     - 0
     - x_c + Q_l 14 (14 directed), x_c - Q_l 0
     - 4,599,639
     - 152.0 s
     - pass
     - ``make test-exact-count-w32_exact-16``
   * - W32, 2^16, 58 + 4
     - tqscale int
     - 100,352
     - 0
     - 0
     - u from 0 to 57, mean 28.50, 95% in 24 to 33
     - 6,034,054
     - 201.7 s
     - pass
     - ``make test-exact-count-w32_exact-16``

The conversion path was first driven from Python (``make test-exact-full``, ``dv/unit/exact/test_exact_path.py``)
on the simulator at 150 to 700 cycles per second. It reached 100,352 coefficients per command only on the W64
N = 2^12 set, none wrong, and 55,296 modup coefficients of the W32 N = 2^12 set before its time limit, on the
RTL of commit ``5bd3abb`` and later. The Verilator build of that testbench makes every signal public and was
no faster.

The top-level share of every set runs on the whole design (``dv/tb/rp_tb_top.sv``, the same configurations),
through descriptors, the DMA and the scratchpad, and is given in the following table. Each run checks one
command of three polynomials (3,072 coefficients) per scaling command, with the directed inputs in the first
polynomial; moddown on the W32 N = 2^16 set fits two (2,048). The first two rows ran on the final RTL of this
release through ``make test-exact-ci`` on the simulator, at a load of 7 to 12. The other rows were made before
this release, on the RTL before the changes of section `Simulation speed`_. ``make test-exact-ci`` ran both
N = 2^12 sets on the simulator and ``make test-vexact-ci`` ran the W32 one under Verilator. The other sets ran through their own
targets with ``EXACT_COEFS=1024``, which gives one command per scaling command. Runs not finished at the time
limit were stopped, and their counts are those of the commands that retired before. No coefficient was wrong
outside the guard band, and none inside it beyond the allowed off-by-one. The top-level test now also counts
the off-by-ones inside the band. The W32 exactness model built for profiling ran the N = 2^12 set twice
(``make prof-w32_exact``), before and after the adder change, with 3,072 coefficients per command, 8, 8 and 10
inside the band and none wrong, and the second run found 3, 3 and 4 of them off by one. The W64 layout top ran
the same set (``make prof-w64_layout``) with 3,072 coefficients for modup, moddown and rescale and 2,048 for
tqscale, none wrong.

.. list-table::
   :header-rows: 1

   * - Build, Table 1 set, Q + P primes
     - Coefficients checked per command
     - Inside the guard band
     - Wrong
     - Simulator, state, cycles, time
     - Make target
   * - W64, 2^12, 2 + 4, final RTL
     - modup 3,072, moddown 3,072, tqscale 3,072, rescale 3,072
     - 8, 8, 10, 0, of which 3, 3, 4, 0 off by one
     - 0, 0, 0, 0
     - the simulator, finished, 41,417 cycles, 136 s
     - ``make test-exact-ci``
   * - W32, 2^12, 4 + 4, final RTL
     - modup 3,072, moddown 3,072, tqscale 3,072
     - 8, 8, 10, of which 3, 3, 4 off by one
     - 0, 0, 0
     - the simulator, finished, 46,161 cycles, 116 s
     - ``make test-exact-ci``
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

Simulation speed
----------------

The models of the W32 exactness configuration and of the W64 layout top were profiled under Verilator with one
C++ function per statement (``--prof-cfuncs``) and gprof. ``make prof-<build>`` (``w32_exact``, ``w64_exact``
or ``w64_layout``) builds such a model, runs the exactness test on the N = 2^12 set with one command of three
polynomials per scaling command, and writes the flat profile to ``build/test/prof_<build>.txt``. The W64
exactness configuration was not profiled. gprof sees only the model. The Python of the testbench, its bus
models and the reference model run in libraries outside its view.

The five functions with the most self time in each profile are given in the following table, as shares of
the model's own time. A function named after an RTL line is the statement at that line. The runtime
functions are attributed to their callers from the call graph.

.. list-table::
   :header-rows: 1

   * - Model, RTL
     - Functions, share of model time
     - Model time, cycles
     - Make target
   * - W32 exactness, before the changes below
     - ``_vl_insert_WW`` 11.2% (wide part-select writes, most from the commit queues), the commit queue of
       unpacked arrays written in a loop (the stage lines of ``rp_lane_slice``) 9.0%, ``rp_lane_add`` line 24
       7.1%, ``rp_prng_round`` line 85 5.8%, assertion sampling 4.4%
     - 84.1 s, 46,161 cycles
     - ``make prof-w32_exact``
   * - W64 layout top, before the changes below
     - ``_vl_insert_WW`` 20.5% (from the wide adds of ``rp_lane_add``, the row port of ``rp_lane_csa`` and the
       placement loop of ``rp_bconv_mul``), ``rp_lane_add`` line 24 8.0%, ``VL_ADD_W`` 5.6% (adds of
       ``rp_lane_add`` over 64 bits), ``rp_lane_csa`` line 9 4.7%, trigger clearing of the scheduler 4.6%
       (attributed to ``rp_lane_add``)
     - 160.2 s, 36,457 cycles
     - ``make prof-w64_layout``
   * - W32 exactness, with the adder change only
     - ``_vl_insert_WW`` 11.7%, the commit queue 10.5%, ``rp_lane_add`` line 25 5.6%, ``rp_prng_round`` line
       85 5.4%, assertion sampling 4.0%
     - 77.2 s, 46,161 cycles
     - ``make prof-w32_exact``

The packed stage lines of ``rp_lane_slice`` and ``rp_bconv_col`` came after these runs, and neither model was
profiled again with them before the time limit. Their effect was checked only in the C++ that Verilator writes
with ``--public-flat-rw``: the queues of the lane slices and the columns are gone from it.

Three causes stand out, and the changes of this release address the first.

* Unpacked arrays written in a loop of non-blocking assignments are committed through a queue, element by
  element, on every clock. The cocotb build of Verilator makes every signal public (``--public-flat-rw``),
  which keeps Verilator from splitting such arrays. A build of the same RTL without it has no queue. The
  stage lines of ``rp_lane_slice``, one set per lane, and the x delay line of ``rp_bconv_col``, one per
  column, are now packed arrays, and the levels of ``rp_lane_add`` are block variables. 15 queues of single
  instances remain in ``rp_lane``, ``rp_bconv``, ``rp_ew`` and ``rp_scale``.
* Most of the combinational logic of the lanes and the conversion array lies in the cone of the top-level
  inputs, through the scratchpad grant, so Verilator evaluates it again each time the testbench writes an
  input: 197,649 input evaluations over 46,161 cycles in the W32 exactness run, 4.3 per cycle.
* The model is a small part of a top-level run. It took 84 s of the 453 s of the first W32 exactness run and
  160 s of the 989 s of the W64 layout run. The rest is the Python of the testbench, its AXI models and the
  reference model, and time spent waiting for a core. On the conversion-path testbench, which drives few
  inputs, a sample of the simulator's process gave 90% of the time to the simulator and its compiled code
  and 8% to Python.

The runs and their speeds are given in the following table. Every run shared the machine, whose load stayed
above its 8 cores at every measurement, so the wall-clock figures do not compare between runs. The model time
per cycle from gprof does.

.. list-table::
   :header-rows: 1

   * - Run
     - Load (1 minute)
     - Cycles, wall time
     - Cycles per second, wall
     - Cycles per second of model time
     - Make target
   * - W32 exactness top, Verilator with gprof, before
     - 11 to 12
     - 46,161 in 453 s
     - 102
     - 549
     - ``make prof-w32_exact``
   * - W32 exactness top, Verilator with gprof, adder change only
     - 15
     - 46,161 in 616 s
     - 75
     - 598
     - ``make prof-w32_exact``
   * - W64 layout top, Verilator with gprof, before
     - 15 to 16
     - 36,457 in 989 s
     - 37
     - 228
     - ``make prof-w64_layout``
   * - Conversion path, W64 N = 2^16 set, modup and moddown, simulator
     - 16
     - 40,950 after the basis, in 241 s
     - 170
     - not measured
     - ``make test-exact-path-w64_exact-16 EXACT_COEFS=1024 RP_EXACT_KINDS=modup,moddown``
   * - Conversion path, the same under Verilator
     - 15
     - 81,915 after the basis, in 507 s
     - 162
     - not measured
     - ``make test-exact-vpath-w64_exact-16 EXACT_COEFS=2048 RP_EXACT_KINDS=modup,moddown``
   * - Conversion path, W64 N = 2^12 set, first run of the full count, simulator
     - 14 to 17
     - 707,439 after the basis, in 3,857 s
     - 183
     - not measured
     - ``make test-exact-full``

Verilator no longer reports circular logic (UNOPTFLAT) in ``rp_dma_xor`` and ``rp_csr_count``, whose swap
stages and carry chain are now variables of one block, and it reported none in the term count of
``rp_bconv`` in any of the models built for this release. It still reports ``rp_auto_net`` and
``rp_auto_ctl``. The rewritten adder, swap network and counter were proved equal to the versions before by
equivalence checking of Yosys: ``rp_lane_add`` at widths 16, 64, 70, 134 and 136, ``rp_dma_xor`` at 8 x 4,
16 x 8 and 32 x 4 (64 x 8 did not finish in 500 s and was stopped), and ``rp_csr_count`` at 64, 48 and 40 bits,
the last two saturating. These checks were run by hand and are not a make target.

Layout results
--------------

``make pnr`` takes each layout-size build as a list of runs through the wrappers in ``syn/wrappers``, from one
``config.mk`` per build (``syn/pnr/<build>``) and ``syn/rp_clock.sdc``. Units are laid out whole where the flow
takes them. The lanes, the conversion array and the key generator, each far past 40,000 synthesized cells, are
laid out by their repeated part (one lane slice, one conversion column, one SHAKE128 core, one rejection
sampler) and by the logic around the parts: rp_lane with one lane (its constant store, constant pipeline and
valid and tag stages), rp_bconv without its columns (``rp_bconv_ctrl``), the sequencer and the chunk writer of
rp_prng, and rp_prng with one core (``prng_one``). The writer is laid out with two slots in place of twelve. The
run ``prng_one`` takes the build's configuration with ``prng_cores`` set to one, so it holds the abort register,
absorb block and load select of rp_prng, which no other run holds, around the sequencer, one core, its two
samplers and a writer of two slots (K3). Both come from the same ``config.mk`` and constraints as every other run.
The whole tops are 1.5 million (W32) and 2.6 million (W64) cells and were not taken whole. The register files
of rp_ntt are placed in back-to-back columns with channels between them (``syn/pnr/rp_macro_columns.tcl``) in a
core at 35% utilization, because the first W64 run, with the macros placed by the flow, was still congested at
global routing when it was stopped.

The ports of every run are given budgets that add up across each connection between two units. The driver
has the signal at its port after a share of the period, and the receiver takes it as arriving after that share
and a wire share of 0.05 T (139 ps), so both sides and the wire fit in one period whatever logic either side
puts on its part of the path. Each side gets 0.475 T unless the table ``budgets`` of ``syn/rp_clock.sdc`` gives
the connection other shares. Its rows are the connections with logic from port to port inside a unit (the
dispatch of the lane controller, the ready of the ``ct`` port of rp_dma, the scratchpad grant and ECC injection,
the parts of the conversion array and of the key generator) and those whose driver is a bare register (the busy
flags, the set information of rp_csr). Each row names both sides, and the file refuses a row whose receiver takes
its input before the driver's share and the wire have passed. The load select of rp_prng between the
sequencer's job valid and the loads of the cores and samplers is given 0.05 T of its own, and its two-gate split
of the core boundaries is taken out of the wire share.

The minimum delays are +32 ps on inputs and -32 ps on outputs. No output of a neighbour changes earlier than the
smallest clock-to-output of the kit's flip-flops at the fast corner (32.2 ps), and every output holds at least
as long, which covers the largest hold time there (31.7 ps). At the slow corner the clock-to-output exceeds the
hold time. Inputs are driven by a BUFx2 cell and outputs carry 4 fF. The router times the delays against the
clock at the clock pin of one register, which follows the tree in each corner, so a neighbour's register is
taken to get the clock when this unit's registers do. Synthesis, which times no hold, gives them on a virtual
clock. A virtual clock that follows the tree was tried first and takes its soonest arrival over both corners
as early and the slow corner's as late, so every port paid the difference between the two trees (K48). No
whole top is laid out (K3), so the wire share is an allowance that no layout has measured, and the skew
between two units' trees is not budgeted.

Slacks are setup / hold at 2,778 ps. ``make pnr-<unit>-<build>`` runs one unit and prints its line, ``make
pnr-report-<build>`` prints the lines of every run of a build from the flow's reports, and ``make
equiv-<unit>-<build>`` proves the routed netlist equal to the RTL. The commit is that of the RTL a run was made
on. The runs are given in the following table.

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
     - Commit
   * - W64 layout, rp_csr
     - 19,325
     - 49.0%
     - +641.5 / +26.6 ps
     - +745.4 / +24.2 ps
     - 0
     - pass
     - equal
     - ``b9b8c14``
   * - W64 layout, rp_cmd
     - 234,689
     - 49.8%
     - +77.2 / +13.5 ps
     - +656.4 / +8.8 ps
     - 0
     - pass
     - equal
     - ``641f33d``
   * - W64 layout, rp_dma
     - 152,628
     - 44.6%
     - +116.7 / +23.3 ps
     - +216.9 / +11.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_spad
     - 47,446
     - 46.0%
     - +39.6 / +34.0 ps
     - +211.4 / +13.6 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_lane_ctrl
     - 12,187
     - 5.8%
     - +57.6 / +35.9 ps
     - +209.6 / +30.3 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_ntt
     - 188,652
     - 38.0%
     - +100.3 / +12.8 ps
     - +264.9 / +5.8 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_ew
     - 53,035
     - 51.2%
     - +173.3 / +16.0 ps
     - +304.4 / +22.8 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_lane_slice (one of eight)
     - 63,078
     - 47.3%
     - +374.6 / +18.5 ps
     - +1198.4 / +19.4 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_lane_one (rp_lane with one lane: constant store, constant pipeline, valid and tag stages)
     - 67,065
     - 47.3%
     - +303.7 / +18.3 ps
     - +899.4 / +19.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_scale
     - 17,321
     - 47.5%
     - +79.2 / +13.8 ps
     - +376.3 / +2.8 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_bconv_col (one of eight)
     - 109,125
     - 30.6%
     - +17.9 / +22.5 ps
     - +174.8 / +19.4 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_bconv_ctrl (rp_bconv without its columns)
     - 56,766
     - 15.0%
     - +63.9 / +19.6 ps
     - +130.1 / +4.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_auto
     - 16,904
     - 56.6%
     - +448.3 / +43.3 ps
     - +565.7 / +26.5 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_prng_core (one of six, the same in both builds)
     - 37,405
     - 52.1%
     - +166.9 / +18.5 ps
     - +772.6 / +23.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_prng_sampler (one of twelve)
     - 42,106
     - 54.5%
     - +380.6 / +38.6 ps
     - +473.5 / +22.4 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_prng_seq
     - 4,059
     - 50.7%
     - +172.3 / +16.0 ps
     - +297.0 / +12.9 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_prng_writer (two slots of twelve)
     - 39,315
     - 2.5%
     - +50.1 / +38.0 ps
     - +119.3 / +20.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_prng with one core of six (``prng_one``)
     - 109,199
     - 48.9%
     - +563.8 / +21.7 ps
     - +681.0 / +18.5 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W64 layout, rp_link
     - 61,603
     - 48.8%
     - +439.6 / +14.4 ps
     - +614.8 / +17.8 ps
     - 0
     - pass
     - undecided (K55)
     - ``641f33d``
   * - W32 layout, rp_csr
     - 19,370
     - 49.1%
     - +656.8 / +21.4 ps
     - +748.0 / +21.5 ps
     - 0
     - pass
     - equal
     - ``b9b8c14``
   * - W32 layout, rp_cmd
     - 232,205
     - 49.6%
     - +77.1 / +14.2 ps
     - +634.3 / +12.6 ps
     - 0
     - pass
     - equal
     - ``641f33d``
   * - W32 layout, rp_dma
     - 131,575
     - 44.5%
     - +124.4 / +50.2 ps
     - +220.8 / +21.4 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_spad
     - 26,191
     - 45.8%
     - +30.3 / +32.9 ps
     - +195.3 / +11.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_lane_ctrl
     - 7,842
     - 13.3%
     - +94.2 / +36.8 ps
     - +230.7 / +30.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_ntt
     - 151,815
     - 40.4%
     - +106.4 / +46.2 ps
     - +259.1 / +12.3 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_ew
     - 53,301
     - 48.3%
     - +177.2 / +37.8 ps
     - +306.0 / +22.3 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_lane_slice (one of eight)
     - 18,465
     - 47.0%
     - +420.3 / +17.0 ps
     - +1227.6 / +18.1 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_lane_one (rp_lane with one lane: constant store, constant pipeline, valid and tag stages)
     - 57,282
     - 47.2%
     - +499.2 / +17.6 ps
     - +996.9 / +18.3 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_scale
     - 60,733
     - 53.4%
     - +200.5 / +21.3 ps
     - +436.2 / +11.4 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_bconv_col (one of eight)
     - 38,149
     - 15.0%
     - +42.7 / +20.1 ps
     - +191.9 / +21.0 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_bconv_ctrl (rp_bconv without its columns)
     - 65,700
     - 21.0%
     - +77.0 / +13.0 ps
     - +137.0 / +9.3 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_auto
     - 21,591
     - 48.1%
     - +452.5 / +41.2 ps
     - +685.5 / +18.5 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_prng_sampler (one of twelve)
     - 40,432
     - 51.5%
     - +298.7 / +33.3 ps
     - +436.0 / +21.2 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_prng_seq
     - 15,475
     - 48.1%
     - +197.8 / +18.8 ps
     - +310.7 / +20.1 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_prng_writer (two slots of twelve)
     - 17,877
     - 4.8%
     - +76.5 / +32.3 ps
     - +135.9 / +26.8 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_prng with one core of six (``prng_one``)
     - 133,886
     - 48.4%
     - +457.6 / +18.7 ps
     - +658.8 / +18.7 ps
     - 0
     - pass
     - equal
     - ``79c0019``
   * - W32 layout, rp_link
     - 43,336
     - 48.8%
     - +429.5 / +17.8 ps
     - +604.6 / +19.0 ps
     - 0
     - pass
     - undecided (K55)
     - ``b9b8c14``

The cells are those of the routed netlist, with the buffers of layout and without fill and tap cells. Every
run of the table was checked with the unknown values of the RTL required to match (K38).

The chunk writer reads the chunks of every sampler, 98,304 bits over twelve slots at W64. Its run keeps the
reorder pick-up, row assembly, bank placement and scratchpad request whole, and takes the chunks of two slots
(one core's two streams) as ports. Its die is sized for those 16,384 (W64) and 8,192 (W32) input pins rather
than for its cells, hence the utilization of 2.6% and 4.8%.

The run ``prng_one`` is rp_prng with the count of cores of its configuration set to one. Synthesis gives 95,309
cells (W64 layout) and 117,174 cells (W32 layout), with a layout estimate that meets the clock by 234 and 105 ps.
After layout the cells take 16,545.7 and 18,210.4 um^2. The job fields, the absorb block and the abort register
reach one core and two samplers there, where the six cores of the builds take six and twelve, and the load
select and the OR of the job handshake are 2 bits wide in place of 12. Those nets are therefore laid out at a
sixth of their fan-out, and no run holds them at six cores. Each equivalence check took about a minute (34 s at
W64 layout and 64 s at W32 layout).

The fixes made before the runs of the table, and every attempt, are given in the following table.

.. list-table::
   :header-rows: 1

   * - Run and attempt
     - Change
     - Outcome
   * - rp_dma, W64 layout, attempt 1 (earlier release)
     - port delays on the clock port, core for the cells at 45%
     - hold missed by -149.7 ps (WC) and -56.4 ps (BC) after 7,675 repairs, the rows full; equivalence undecided
   * - rp_dma, W64 layout, attempt 2 (earlier release)
     - port delays on the virtual clock that follows the tree, core for the cells at 40%
     - pass, 18,129 hold buffers at the tree step, 38.8 minutes and 4.1 GB in the flow
   * - rp_dma, W64 layout, attempt 3 (``42f16fb``)
     - flop FIFOs read only inside their depth (K38)
     - hold missed by -1.3 ps at BC from ``p_words_q[505]`` of rp_dma_store to the write data of a store buffer macro, every other figure met; equal with unknown values required to match
   * - rp_dma, W64 layout, attempt 4 (``make pnr-dma-w64_layout``)
     - hold repair to 20 ps past zero (``HOLD_SLACK_MARGIN`` of the rp_dma runs in the Makefile)
     - pass, 14.0 ps of hold at BC
   * - rp_cmd, both layout builds, attempt 1 (``a9b8cd2``)
     - the final RTL, with the job queue of walked transforms (``u_lane_jobs``)
     - every figure met (174,295 and 172,053 cells, +333.4 / +262.4 ps of setup at WC), equivalence without an answer: two of the eight fakeregfile_32x46 macros of ``u_lane_jobs`` hold bits of the job word that nothing reads, so synthesis left them out, while the reference keeps every macro
   * - rp_cmd, both layout builds, attempt 2 (``8f3bef9``)
     - synthesis keeps every RAM macro, also one that nothing reads
     - pass (173,633 and 172,799 cells, +257.1 / +211.4 ps of setup at WC), equal with unknown values required to match
   * - rp_cmd, both layout builds, attempt 3 (``make pnr-cmd-<build>``)
     - each walked job queue keeps only the job fields that its walker reads (16 words of 174 and 191 bits, which rp_ram_1r1w keeps in flip-flops), and the walked lane queue leaves out the lookup flag and the constant; at W64 layout synthesis then builds 39 RAM macros in place of 61, none of them with every output unread or holding only a constant (before, two macros of ``u_lane_jobs`` and two of ``u_queue_walk``)
     - pass (189,157 and 188,824 cells, +284.1 / +262.9 ps of setup at WC), equal with unknown values required to match; the W64 layout netlist of ``f5ca0fd`` was checked against the RTL of ``38cc617``, which moves the step table of rp_cmd_program into a package
   * - rp_cmd, both layout builds, on the hoisted rotations (``make pnr-cmd-<build>``)
     - decode, checks and raised handle of hoist and hrot, and their programs in the key-switching sequencer
     - the figures of the table, equal with unknown values required to match (165 s and 152 s)
   * - rp_scale, W64 layout, attempts 1 and 2 (earlier release)
     - 42 fakeregfile_128x64 macros
     - 3,423 router violations, 3,362 of them within 3 um of a fakeregfile_128x64 macro
   * - rp_scale, W64 layout, diagnostic run
     - port delays on the virtual clock, not yet following the tree, 42 fakeregfile_128x64 macros
     - stopped after the second routing pass with 4,594 violations, 3,184 of them M4 spacing to the macros' fixed shapes
   * - rp_scale, W64 layout, attempt 3 (``make pnr-scale-w64_layout``)
     - 128-word arrays on 84 fakeregfile_64x64 macros
     - pass, no violation
   * - every run, both layout builds, under the port budgets, attempt 1
     - port delays on a virtual clock that follows the tree
     - rp_ew, rp_bconv_ctrl, rp_bconv_col, rp_spad and the rp_prng sampler and writer missed hold at BC by up to 161.1 ps after up to 16,105 hold repairs, and rp_bconv_ctrl setup by 106.4 ps at WC on ``mac_const_i`` to ``const_o``; the virtual clock took its soonest arrival over both corners as early and the slow corner's as late (K48)
   * - rp_ew and rp_bconv_ctrl, W64 layout, attempt 2
     - the tree held to 50 ps of skew, then built without insertion delays
     - no change for rp_bconv_ctrl; rp_ew stopped at global routing, congested by 13,530 hold buffers
   * - every run, both layout builds, attempt 3 (``make pnr-<unit>-<build>``)
     - the router's port delays against the clock at one register's clock pin
     - rp_spad at W64 layout missed setup by 332.3 ps on the scratchpad grant with seven requesters
   * - rp_bconv_col and rp_bconv_ctrl, both layout builds
     - the aux constant ``const_extra`` between the control and the columns brought out of both wrappers
     - before, the control's run dropped the aux constant logic and the column's left its input undriven, so the W32 column's equivalence had no answer
   * - every run, both layout builds, with the tile link (``make pnr-<unit>-<build>``)
     - the link unit as the eighth scratchpad requester, the wider micro-operation header and error code, and the link's scratchpad ports budgeted as the other requesters'
     - the figures of the table, rp_spad at W64 layout among them (K49 closed); the first runs of the link, rp_cmd and rp_csr stopped on a full disk and were made again

The hold misses of rp_dma were read from the design after the clock tree (the flow of ``make
pnr-dma-w64_layout`` with the earlier constraints, stopped after that step). Of the endpoints that missed hold,
6,702 were registers fed from input ports, the worst ``abort_i[3]`` to ``abort_q[3]`` at -599 ps, and 16 were
registers fed from RAM macros, the worst -12 ps. None started at a register. The tree reached the registers 365
to 768 ps after the clock port, against a minimum input delay of 139 ps from the clock port, and the reset input
took a chain of 20 hold buffers. The repair stopped at its limit of 33,186 buffers with -599 ps left. With the
port delays on the virtual clock, the same step found 5,552 endpoints at -98.8 ps at worst and closed them with
18,129 buffers. The tree's skew also fell from 391 ps to 28 ps in that run; the cause of the earlier skew was
not found.

The violations of rp_scale at W64 layout lay at the pin edges of its 42 fakeregfile_128x64 macros. That macro's
M4 supply stripes begin 24 nm past the end of its pins (72 nm in fakeregfile_64x64 and fakeregfile_32x46), and
3,184 of the 4,594 violations of the diagnostic run were spacing faults to those fixed shapes on M4. The RAM
wrapper no longer maps arrays to fakeregfile_128x64: a 128-word array takes two rows of fakeregfile_64x64, which
costs 183 um^2 of macro area per 64-bit column (rp_scale at W64 layout grew from 12,043 to 19,931 um^2 of cells
and macros).

The SHAKE128 core is the same in both builds, so its W64 run stands for both. The gate-level results of
the whole tops are given in section Gate-level results.

The runs of rp_prng_seq were made again on the final RTL with the unknown values of the RTL required to match.
Their cells and slacks equal those of the runs at ``28fbd20`` (W64 layout) and ``0730463`` (W32 layout), whose
checks had taken those values as don't-care. The wrappers of the chunk writer and the rejection sampler carry the
fill count between the two, which the writer takes in the layout builds, and their runs at ``7fffa69`` were made
with these wrappers.

Gate-level results
------------------

The gate-level test takes the synthesized netlist of a whole layout-size top with the RAM macro models of
``rtl/sim`` through two checks. ``make test-gate-x-<build>`` runs the register test in the simulator with the
kit's cell models, every register starting at X, and the harness asserts that the valid and ready outputs of
the three ports and the interrupt are known at every clock edge after reset. ``make test-gate-vrun-<build>``
moves data through the datapath. It loads one limb at N = 2^10, runs ntt, stores the result, runs intt and
stores again, and compares both stored images, the six completion records, RETIRED, IRQ_STATUS and ``irq_o``
with the model (``dv/tests/rp_gate_case.py``). It runs under Verilator from a random two-state start
(``+verilator+rand+reset+2``, seed 1), with the host steps, the memory images and the write logs in files, and
the harness's watchdog fails the run after 100,000 cycles. ``make test-gate-vrun-rtl-<build>`` runs the same
case on the RTL, where it took 10,460 cycles after reset on W32 layout on the release merge and on ce74f5e,
10,660 on 29a66b5 and 10,820 on W64 layout on ce74f5e, the counts of the netlist runs.

The kit's register models clock through pins that only their specify blocks drive, which Verilator ignores.
Synthesis therefore also writes a model of each cell from the function of its liberty entry, and the netlist
with these functions in place of its cells (see ``tools/``), which Verilator reads. Until this release that
netlist was one flat module (``TOP.flat.sv``). On W32 layout it took Verilator 9.7 GB, and on W64 layout its
Verilator step was stopped unfinished after 33 minutes and 16.5 GB. As cell instances the W32 layout netlist
had taken Verilator 15.4 GB before it wrote any C++.

The rule of the gate-level test now synthesizes the top with its hierarchy kept. Every module of the RTL
keeps its ports and is built once for all its instances, so a lane slice, a sampler, a conversion column or a
RAM bank stands once in the netlist, and modules with other parameter values are written as variants. The
two-state form keeps the same modules, with the cell functions flattened into them (``TOP.hier.sv``). Nothing
is optimized across the kept ports, so this netlist has more cells than the flat one and is not the netlist
that layout takes (section Layout results). ``dv/scripts/gate_blocks.py`` picks the repeated modules that
Verilator compiles as hierarchy blocks, once for all their instances. From the top down it takes each module
that stands more than once and holds at least 0.3 MB of the two-state text (``GATE_BLOCK_MB``), and searches no
further below it. The blocks of each build are given in the following table.

.. list-table::
   :header-rows: 1

   * - Build
     - Blocks (instances)
     - Share of the elaborated netlist
   * - W32 layout
     - rp_bconv_col (8), rp_lane_slice (8), rp_prng_sampler (12), rp_prng_round (12), three rp_ram_1r1w variants (14, 4, 3), an rp_mont variant (13), rp_dma_client (4), an rp_cmd_queue variant (2), an rp_cmd_fifo variant (3)
     - 80% of 143 MB, 13.2 MB once each
   * - W64 layout
     - rp_bconv_col (8), rp_lane_slice (8), rp_prng_sampler (12), rp_prng_round (12), two rp_ram_1r1w variants (6, 3), an rp_mont variant (11), rp_dma_client (4), an rp_cmd_queue variant (2), an rp_cmd_fifo variant (3)
     - 90% of 206 MB, 22.2 MB once each

The model is compiled at -O0 with Verilator's renaming of identifiers (``--protect-ids``). Verilator warns of
circular logic (UNOPTFLAT) on 48 signals of rp_dma and rp_prng in the W64 layout netlist, whose cause was not
traced, and evaluates that logic again until it settles.

``make test-gate-unit-cmd-<build>`` runs the netlist of rp_cmd that the layout run synthesizes beside its RTL
in the command unit testbench, from X, and asserts that its control outputs are known and equal to those of
the RTL at every clock edge after reset. On the decomposed-key RTL (``0b113ca``, netlists synthesized from it
by the rule of the layout run) both passed their three cases: the ring program, the conversion programs of both
domains and, on W64 layout, rescales by two and three primes in both domains with one and two polynomials (W32
layout builds no rescale). None of the three cases runs a key switch with a decomposed key. The whole-top
gate-level checks above were not run on this RTL.

The whole tops synthesized for the gate-level test are given in the following table. Wall time and peak
memory are those of the synthesizer alone and of the two-state step. The kept-hierarchy rows were made by the
rule of the gate-level test (``build/synth/<build>_hier``, written by ``make test-gate-x-<build>`` and
``make test-gate-vrun-<build>``) with three threads on W64 layout and four on W32 layout, at a load of 5 to 16
from other work on the machine. The flat rows were made with two threads unless noted.

.. list-table::
   :header-rows: 1

   * - Build, RTL, form
     - Cells (registers, RAM macros)
     - Slack, estimate / bare
     - Synthesis, wall time and peak memory
     - Two-state form, wall time and peak memory
   * - W32 layout, ce74f5e, kept hierarchy
     - 1,956,699 (382,869, 959)
     - +8 / -17,520 ps
     - 51 s, 2.3 GB
     - 37 s, 3.1 GB
   * - W64 layout, ce74f5e, kept hierarchy
     - 3,529,847 (376,227, 1,036)
     - +8 / -18,493 ps
     - 120 s, 3.3 GB
     - 68 s, 3.7 GB
   * - W32 layout, release merge 7f3d9a8, flat
     - 1,540,225 (341,802, 957)
     - +3 / -7,420 ps
     - 190 s, 4.4 GB
     - 128 s, 8.4 GB
   * - W32 layout, 29a66b5, flat
     - 1,500,664 (339,170, 931)
     - +8 / -9,595 ps
     - 177 s, 4.6 GB
     - 110 s, 8.0 GB
   * - W64 layout, release merge 7f3d9a8, flat
     - 2,214,432 (341,420, 1,034)
     - +52 / -5,684 ps
     - 420 s, 6.5 GB (one thread)
     - not written
   * - W64 layout, 29a66b5, flat
     - 2,208,752 (338,090, 996)
     - +20 / -5,684 ps
     - 296 s, 7.2 GB
     - 157 s, 12.6 GB

The worst bare paths of the flat netlists run from the write-data register of rp_scale's store stage
(``u_top.u_scale.u_store.wdata_q``) into its RAM macros and register arrays. In the kept-hierarchy netlists
they run from the control word of ``rp_bconv_ctrl`` (``u_top.u_bconv.u_ctrl.back_q`` on W32 layout,
``front_q`` on W64 layout) into the accumulators and products of every conversion column. Both are nets that
the netlist leaves for layout to buffer, and the estimate with that buffering meets the clock.

The runs are given in the following table. Verilator's figures are those of ``/usr/bin/time -v`` on the
Verilator step, whose peak is that of its largest process. The hierarchy blocks are verilated by processes of
their own beside the first, which keeps the design it has read, so the processes of the step together held
more, as the table notes. The load is the one-minute load average of the machine during the run.

.. list-table::
   :header-rows: 1

   * - Check
     - Build, netlist, RTL
     - Result
     - Run, load
     - Make target
   * - One limb through load, ntt, store, intt and store, random two-state start
     - W32 layout, kept hierarchy, ce74f5e
     - passed: 10,460 cycles after reset, the count of the RTL, both stored images (2,048 words), the six records, RETIRED, IRQ_STATUS and ``irq_o`` equal to the model
     - Verilator 15.3 min and 3.9 GB (6.3 GB for all its processes, blocks one after the other), C++ 6.1 min and 1.1 GB on four jobs, run 154 s at 67.9 cycles per second in 77 MB; load 5.5 to 16.7
     - ``make test-gate-vrun-w32_layout``
   * - The same, with the blocks verilated two at a time
     - W32 layout, kept hierarchy, ce74f5e
     - passed: 10,460 cycles after reset, both stored images, the six records, RETIRED, IRQ_STATUS and ``irq_o`` equal to the model
     - Verilator 7.6 min and 3.9 GB (6.3 GB for all its processes), C++ 5.9 min and 1.1 GB on two jobs, run 132 s at 79.3 cycles per second in 77 MB; load 0.5 to 5.4
     - ``make test-gate-vrun-w32_layout``
   * - One limb through load, ntt, store, intt and store, random two-state start
     - W64 layout, kept hierarchy, ce74f5e
     - passed: 10,820 cycles after reset, the count of the RTL, both stored images (2,048 words), the six records, RETIRED, IRQ_STATUS and ``irq_o`` equal to the model
     - Verilator 9.4 min and 3.9 GB (15.6 GB for all its processes, six blocks at a time), C++ 3.6 min and 0.8 GB on six jobs, run 210 s at 51.5 cycles per second in 119 MB; load 4.4 to 10.0 during Verilator and C++, for which the machine was held alone, and 4.1 to 5.4 during the run for Verilator and C++
     - ``make test-gate-vrun-w64_layout``
   * - Control outputs known after reset, from X
     - W64 layout, kept hierarchy, ce74f5e
     - passed: every valid and ready output and the interrupt known at each of the 752 clock edges after reset
     - 470 s and 17.7 GB for compile and run on eight threads, 438 s of it in the test at about 1.7 cycles per second; load 2.4 to 6.9, with the machine held alone
     - ``make test-gate-x-w64_layout``
   * - Control outputs known after reset, from X
     - W32 layout, kept hierarchy, ce74f5e
     - passed: every valid and ready output and the interrupt known at each of the 752 clock edges after reset
     - 425 s and 18.0 GB for compile and run on eight threads, 409 s of it in the test at about 1.8 cycles per second; load 2.6 to 5.3, with the machine held alone
     - ``make test-gate-x-w32_layout``
   * - Control outputs known after reset, from X
     - W32 layout, flat, 7f3d9a8
     - passed: every valid and ready output and the interrupt known at each of the 752 clock edges after reset
     - 565 s and 16.2 GB for compile and run, about 1.5 cycles per second
     - ``make test-gate-x-w32_layout``
   * - One limb through load, ntt, store, intt and store, random two-state start
     - W32 layout, flat, 7f3d9a8
     - passed: 10,460 cycles after reset, the count of the RTL, both stored images (2,048 words), the six records, RETIRED, IRQ_STATUS and ``irq_o`` equal to the model
     - Verilator 15.8 min and 9.7 GB, C++ 11.2 min and 3.1 GB, run 165 s at 63.4 cycles per second in 131 MB
     - ``make test-gate-vrun-w32_layout``
   * - The same
     - W32 layout, flat, 29a66b5
     - passed: 10,660 cycles after reset, both stored images (2,048 words), the six records, RETIRED, IRQ_STATUS and ``irq_o`` equal to the model
     - Verilator 15.2 min and 9.5 GB, C++ 15.4 min and 5.6 GB, run 192 s at 55.6 cycles per second in 128 MB
     - ``make test-gate-vrun-w32_layout``
   * - The same
     - W64 layout, flat, 559624d (2,235,842 cells)
     - not finished: the Verilator step was stopped after 33 minutes at 16.5 GB, at the end of the working time
     - 
     - ``make test-gate-vrun-w64_layout``

All four kept-hierarchy runs were made on the RTL of ce74f5e. The netlist they check is not the flat netlist
that layout takes, and the two were not compared with each other (K3). On the RTL of ce74f5e the case took 10,820
cycles on W64 layout and 10,460 on W32 layout as well (``make test-gate-vrun-rtl-<build>``). The first W32 layout run verilated its blocks one
after the other, before the rule ran them ``GATE_THREADS`` at a time; the second ran the rule as it stands. The runs from X need the machine to itself, because the simulator held 17.7 GB (W64 layout) and
18.0 GB (W32 layout, against 16.2 GB for its flat netlist) of the 23 GB.

Formal proofs
-------------

``make formal`` runs every proof of ``dv/formal`` with SymbiYosys, each from its own folder, and passes a proof
only on PASS. Every proved property is also a concurrent assertion at the end of its unit, which the simulator
runs with the unit's tests. The proofs are listed in the following table. Run one after the other
(``make formal-<proof>``) on the loaded shared machine, the nine proofs took 604 seconds in all, of which ``cmd_sb``
took 83 seconds, ``cmd_fifo`` 139 seconds and ``spad_arb`` 311 seconds. ``credits`` took 66 seconds and
``credits_cover`` 5 seconds when they ran again with the assumption given below. Those runs proved ``spad_arb``
with 7 ports. With the link unit's port the arbiter has 8 ports, and the unbounded proof (PDR) took 467 seconds
on one core beside a lint run and 67 seconds on an idle machine, but in a CI run it had no answer after 1,500
seconds. ``spad_arb`` is therefore a bounded proof of 48 cycles, more than three times the 15-cycle bound it
checks, which took 14 seconds (``make formal-spad_arb``).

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
     - one grant per cycle, only to a requesting port, every request granted within 15 cycles counting the grant cycle
     - bounded, 48 cycles from reset, 8 ports, STARVE 8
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
   * - ``link``, ``link_cover``
     - rp_link_rx
     - upstream credits never above B and conserved with the owed and used ones, a header only into a free slot, a forward and a row write once per packet that needs them and in arrival order, slots freed in order after both, the forwarded header that of its slot, the forward requested within F + 3 cycles with writes granted within 4
     - bounded (BMC, depth 18, 79 s), W32 layout (F = 1, B = 6); the cover run reaches its 2 points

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

The line and branch coverage of the ``.ci/run`` of this release (``make coverage-report`` after ``make ci``, on
a fresh clone with an empty home folder, reported again on the same data after the exclusions of ``rp_pkg.sv``
were moved to their lines) is given in the following table. It merges the unit testbenches, the transform
cases, the W32 layout top-level cases, the queue tests and the random-start cases of CI, run under Verilator;
the W64 layout share (``make coverage-w64``) was not part of it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Excluded lines
     - Result
   * - rp_cmd
     - 98.4% (1,429 of 1,452)
     - 98.3% (698 of 710)
     - 0
     - pass
   * - rp_csr
     - 98.8% (244 of 247)
     - 99.2% (119 of 120)
     - 0
     - pass
   * - rp_dma
     - 96.8% (302 of 312)
     - 98.9% (281 of 284)
     - 0
     - pass
   * - rp_spad
     - 93.8% (75 of 80)
     - 94.4% (51 of 54)
     - 0
     - pass
   * - rp_lane
     - 96.0% (238 of 248)
     - 96.9% (62 of 64)
     - 0
     - pass
   * - rp_ntt
     - 99.7% (310 of 311)
     - 97.3% (142 of 146)
     - 48
     - pass
   * - rp_twf
     - 98.7% (154 of 156)
     - 99.4% (179 of 180)
     - 0
     - pass
   * - rp_ew
     - 100.0%
     - 100.0%
     - 0
     - pass
   * - rp_bconv
     - 100.0%
     - 100.0%
     - 30
     - pass
   * - rp_scale
     - 100.0%
     - 100.0%
     - 0
     - pass
   * - rp_auto
     - 92.6% (63 of 68)
     - 98.0% (49 of 50)
     - 0
     - pass
   * - rp_prng
     - 99.6% (222 of 223)
     - 97.8% (88 of 90)
     - 0
     - pass
   * - packages and top level
     - 100.0% (94 of 94)
     - 100.0% (74 of 74)
     - 33
     - pass
   * - total
     - 98.4% (3,674 of 3,734)
     - 98.6% (1,979 of 2,008)
     - 111
     - pass

The excluded lines are the package functions that run only during elaboration and the recovery default of the
transform scheduler, each with its reason in ``dv/coverage/exclusions.txt``. The script matches units by file
name prefix, so ``rp_spad_req_reg.sv`` counts under rp_spad and ``rp_uop_table.sv`` under the packages and top
level.

The table was taken before the link unit had a coverage run. Its files now form the unit rp_link, and the
ring runs ``make cov-test-link-w32_layout-t3`` and ``make cov-test-link-w64_layout-t3`` are in the coverage share
of CI. Merged alone by ``make coverage-report``, these two runs give rp_link 100.0% of lines (316 of 316) and
99.0% of branches (204 of 206). Both missed branches are in ``rp_link_tx.sv``. Line 132 is the link turned on again
while READYs queued before it was turned off are still being dropped, which no case of the two runs reaches.
Line 460 is an injected packet with more than one data flit to go, which only W64 full (F = 16) has.

Of the cover points, 117 were hit and 20 are waived because they cannot occur by construction, each with its
reason in the exclusions, and none is unhit. The bound points of the command queues and of the DMA trackers and
FIFOs that the top level cannot fill are hit by the unit cases of ``make cov-test-cmd`` and ``make
cov-test-dma``, and six of the waived points rest on an assertion of the RTL that checks the bound in every
simulation (K24).

CI time
-------

A ``.ci/run`` of commit f82b53d, with the hoisted rotations, on a fresh clone with an empty home folder and
alone on the 8-core machine took 21 minutes 22 seconds, with 8,376 s of user time and 272 s of system time (144.1
minutes of CPU time, ``/usr/bin/time -v``), and ended with 1,083 passed and 0 failed. The CPU time of its steps
as ``make ci`` summed them was 143.8 minutes, and the same limits on the count apply as below. Line and branch
coverage was 98.5% of lines and 98.5% of branches in total, rp_cmd at 98.6% and 98.1%, every unit at 92.6% of
lines or more, and 164 cover points were hit and 21 waived by construction. The hoisted-rotation cases of CI (eight
on W64 layout on the simulator, eight on W32 layout under coverage) and their four mutant rows added about 30
minutes of CPU time. A run before it on the same RTL failed two mutant rows of rp_bconv, whose test target
selected its cases by a prefix of their names, which the simulator's test filter no longer takes (the target
now gives a pattern).

A ``.ci/run`` of commit f433940, the RTL of release 1.0, on a fresh clone with an empty home folder and alone on
the 8-core machine took 17 minutes 15 seconds, with 6,641 s of user time and 239 s of system time (114.7 minutes
of CPU time, ``/usr/bin/time -v``), and ended with 1,004 passed and 0 failed. The CPU time of its steps as
``make ci`` summed them was 114.6 minutes. Both figures leave out the simulations of the mutant rows that were
killed, because the runner stops them with their process group (section CI and extended runs of the
verification plan), and eight cores for the wall time bound the whole at 138 minutes. The costliest steps were
the W32 layout coverage model (226 s of CPU time), the rp_bconv unit testbench on the macro models under
coverage at W64 layout (203 s), the rp_dma unit testbench likewise (181 s), the rp_cmd unit testbench under
coverage (142 s) and the keyed error stream of seed 6 under coverage (141 s). Line and branch coverage was 98.4%
of lines and 98.6% of branches in total, every unit at 92.6% of lines or more, and 120 cover points were hit and
21 waived by construction. The run of the previous tree that K26 records (43 minutes 9 seconds, 298 minutes of
CPU time) was measured on a machine of the same kind, and the steps that it names as longest took two to three
times their time here (375 s against 177 s for the W32 layout coverage model and 330 s against 124 s for
the Verilator lint of W32 full, both unchanged steps), so the two runs differ by more than the changes to CI
between them, and the cause was not found.

An earlier ``.ci/run`` of the final RTL (559624d) on a fresh clone with an empty home folder took 23 minutes 53 seconds
on the 8-core machine, with 8,106 s of user time and 279 s of system time (140 minutes of CPU time, measured
with ``/usr/bin/time -v``). The machine was not idle: the layout runs of rp_prng and rp_bconv_ctrl ran beside
it, and the load was 11 to 14 for most of the run. It ended with 975 passed and 1 failed. The failure was the
cover point ``ksw_ecc/after_stream``, because the ECC case of the key switch now arms its error while a read
of the key stream is in flight, which hits ``ksw_ecc/during_stream`` on both layout builds. The case
``test_ksw_ecc_error_after_stream`` was added for the other point and passed on both layout builds, and it
joined CI on W32 layout; ``.ci/run`` was not repeated after it. Line and branch coverage of that run was 98.3%
of lines and 98.6% of branches in total, every unit at 92.6% of lines or more, and 119 cover points were hit
and 21 waived by construction. An earlier run of this release (commit b1c1c8c, 27 minutes 47 seconds, 8,371 s
of user time) shared its build folder for its first minutes with a stopped run and is not counted.

