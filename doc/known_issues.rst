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
     - Layout is made unit by unit and by repeated parts. Every run of ``make pnr`` of both layout builds passes every criterion (section Layout results of the results, which gives the commit of each run, its equivalence check and the runs that were not made again on the final RTL). The chunk writer of rp_prng is laid out with two slots in place of twelve (``make pnr-prng_writer-<build>``), and rp_prng whole with one core of six, its two samplers and a writer of two slots (``make pnr-prng_one-<build>``), which holds the abort register, absorb block and load select. The gate-level test runs on netlists of the whole layout-size tops that synthesis writes with the hierarchy kept, in which every module keeps its ports and a repeated module is built once. On the RTL of ce74f5e the W64 layout netlist moved one limb through load, ntt, store, intt and store from a random two-state start under Verilator with both stored images, the records and the registers equal to the model, in 10,820 cycles, the count of the RTL (``make test-gate-vrun-w64_layout``, ``make test-gate-vrun-rtl-w64_layout``), and from X in the simulator every valid and ready output of the three ports and the interrupt was known at each of the 752 clock edges after reset (``make test-gate-x-w64_layout``). The W32 layout netlist passed the same case in 10,460 cycles, the count of the RTL (``make test-gate-vrun-w32_layout``), and from X with every valid and ready output and the interrupt known at each of the 752 clock edges after reset (``make test-gate-x-w32_layout``). Such a netlist has more cells than the flat netlist of the same top (3,529,847 against 2,214,432 at W64 layout), because nothing is optimized across the kept ports, and it is not the netlist that layout takes.
     - Whole layout-size tops are 1.5 million (W32) and 2.2 million (W64) cells, so the builds are laid out unit by unit, and past 40,000 cells by their repeated parts and the logic around them. The writer of rp_prng reads the chunks of all twelve samplers (98,304 bits at W64), so its run takes two slots, the chunks of one core's two streams, as ports. Whole, rp_prng synthesizes to 523,957 cells at W64 layout. Its count of cores is the field ``prng_cores`` of ``rp_cfg_t`` (six in every build), so its run takes the build's configuration with one core, 95,309 cells at W64 layout and 117,174 at W32 layout by synthesis, and 111,009 and 131,130 after layout. In that run the 16-bit abort register, the job fields into the absorb input and the load select (2 bits in place of 12) reach one core and two samplers, so their nets are laid out at a sixth of the fan-out they have in the builds. The simulator runs a whole netlist at about one cycle per second, so the case that moves data runs under Verilator instead, on the netlist that synthesis writes with the function of each cell from its liberty file. As one flat module the W64 layout netlist (559624d, 2,235,842 cells) had not finished its Verilator step after 33 minutes at 16.5 GB. With the hierarchy kept, Verilator compiles each repeated module (conversion columns, lane slices, samplers, SHAKE128 rounds, RAM banks) once as a hierarchy block, and on W64 layout it took 9.4 minutes with 3.9 GB in its largest process and 15.6 GB in all its processes at six blocks at a time, 3.6 minutes of C++ at -O0 and 210 s of run at 51.5 cycles per second. The run from X took 17.7 GB and 470 s in the simulator on W64 layout with the kit's cell models, and the W32 layout run took 18.0 GB, against 16.2 GB for its flat netlist, so both need the shared machine to itself. The kept-hierarchy netlist and the flat netlist of the same top were not compared with each other, and neither check was run on the flat W64 layout netlist. On the previous release the round trip from X had stopped at an unknown ARVALID, which was traced on unit netlists to the step register of rp_cmd_program, which now has a reset (``make test-gate-unit-cmd-<build>``). The round trip from X was not repeated on the whole netlist.
   * - K4
     - Only part of the top-level suite runs on the full-size builds. CI runs the register test on both. Busy slots, the DMA rate, the N = 2^16 transform and the key-switching shapes on the full-size builds run in ``make test-full`` and the perf targets only. At N = 2^16 one limb takes 8,212.1 cycles back to back against 8,192, over 8 limbs (``RP_PERF_LIMBS=8 make perf-ntt16-w64``), 0.2% above the target.
     - The figure divides the time from the start of the ntt to the retirement of the intt by the 16 limb transforms, and the butterfly count is exactly 8,192 per limb, so the target is met only if every butterfly slot is busy from the first cycle to the last. The unit testbench traces each idle issue slot (``RP_NTT_PROFILE=2 make perf-ntt-0``). On the previous RTL it found 1,818 idle cycles at N = 2^16: 1,114 waiting for the twiddle tables of the first two limbs, 510 in a gap of one cycle between tiles, and 194 in the fill and drain of the stream. No fill or drain of each transform was found, because the first tile of the next limb already ran between the two passes of a limb. The gap between tiles was removed, the twiddle bulk of a limb now starts beside its A chain, and the first tile of a limb follows the second pass of the previous limb when its table is far from built. The engine alone then leaves 314 idle cycles (131,386 cycles, 8,211.6 per limb): 44 for the load of the first tile, 27 for the first table words, 93 at each of two turns between passes with no tile to fill them (the first limb, whose successor's table is not built in time, and the last limb), 53 for the lanes and the store of the last tile, and a few single cycles. These remain, so the miss stands at 8,212.1 after the second attempt. The full-size builds simulate at 40 to 85 cycles per second, and the 8-limb run took 31 minutes. N = 2^16 was not run on W32 full at the top level, and ``make perf`` as a whole was not run.
   * - K5
     - At 500 cycles of latency back-to-back loads on ``ct`` reach 0.990 beats per cycle at the port and 0.987 by PERF_DMA_CT_BUSY on W32 layout and W64 layout (``make test-top-w32_layout-test_dma_rate``, ``make test-top-w64_layout-test_dma_rate``), short of one beat per cycle. ``test_dma_rate`` checks each figure against 0.98 and passes. Stores of images on 1 KiB boundaries reach 0.998 or more. W64 full (``make test-top-w64-test_dma_rate``) was not run on this RTL.
     - Each of the 32 reads of a port carries at most 16 beats around a loop of 518 cycles at 500 cycles of latency in the unit testbench, 517 from the address to the last beat and one more to the next address (measured by a probe of the bus that is not committed). The load buffer of 64 slots no longer limits the loop. The beats of a row are given back when the row leaves the buffer output, one cycle after the buffer read, because that row can still be read again (K6). Images off a 1 KiB boundary are slower still (K47). The key port carries only parameter-set tables at the top level, which are limited by their 64-beat buffer and their consumer of one word per cycle rather than by the port (reasoned, not traced), so its image rate is measured by ``make test-dma`` alone.
   * - K6
     - The RAM macros hold read data for one cycle only. The full-size top level was simulated neither with the macro models nor with the behavioural model described here.
     - The behavioural RAM model now does the same. After the cycle of valid read data it drives X (a random word under Verilator) until the next read, so every test checks for the dependence. Three were found and fixed. rp_dma_load lost a row that stalled before its scratchpad write, which failed ``test_arithmetic`` on W32 layout with the macro models. rp_cmd_decode used the handle metadata of a waiting command after its only read, which the new model caught in ``test-cmd`` and at the top level. rp_cmd_retire used a record in COMPOSE after its read cycle, which was found by reading the code. All three now read again while the data is in use. rp_dma_load also releases the buffer slot of a waiting row only when the row moves on, because a new read could otherwise refill the slot first. The table and the records of rp_cmd are flip-flops in the netlist, so only the DMA fault affected the netlist. ``test_row_stall`` of ``make test-dma`` refuses every row write for its first 1 to 24 cycles. The random grant stalls of the other DMA unit tests do not reach the case at W64 full, the configuration that ``make test-dma`` runs: with the row left unread only ``test_row_stall`` failed, and it also failed with the slot released at the buffer read. Every unit test passed with the new model and with the macro models when the model was introduced. With the present rp_dma_load, ``test-dma`` and ``test-fifo``, the unit tests that contain the DMA, and ``test_arithmetic`` and ``test_load_store_roundtrip`` on both layout builds pass with both models (the make targets ending in ``-macros``). ``test_busy_slots`` on both layout builds passes with the new model, with the busy-slot figures unchanged.
   * - K7
     - Closed. A created destination that overlapped its own source at a row offset gave undefined results in rp_ew.
     - The specification now rejects such a command with INVALID (OVERLAP), for the element-wise commands and for ntt and intt into a separate destination. ``test_overlap_elementwise`` (``make test-scale-<build>-test_overlap_elementwise``) checks it at the top level, and the rp_cmd unit test (``make test-cmd``) checks the reason among the invalid reasons.
   * - K8
     - Static timing of the bare synthesized netlists misses the clock on unbuffered high-fanout nets, and by up to about 1 ns on logic paths of minimum-size cells. The worst at full size are the operand RAM write address of rp_ew (-53,184 ps, 540 macro pins, ``make synth-ew-w64``), the estimate RAM write data of rp_scale_store (-43,987 ps, 448 macro pins, ``make synth-scale-w64``), the read address of the rp_auto row buffer behind the scratchpad grant (-20,957 ps before its read side was restructured, about -1,050 ps after, K22) and the store buffer write enable of rp_dma_store (-17,134 ps, 192 macro pins, ``make synth-dma-w64``). The paths are listed in section Synthesis results.
     - Synthesis leaves these nets for layout to buffer, and its estimate with that buffering meets the clock in every unit synthesized for this release. The load buffer of rp_dma_load, the local transform buffers of rp_ntt, the twiddle seed table of rp_twf_const and the constant RAMs of rp_lane were split into RAM parts or banks with registered copies of their enables, slots and addresses, so their worst bare paths meet the clock. The twiddle slice tables of rp_twf_spread (-1,103 ps bare at W64 full) meet the clock after the router's buffering, with +1,635.5 ps of setup on the read address at WC in the W64 layout of rp_ntt. rp_ew, rp_scale, rp_dma and rp_auto meet setup at both corners in their layouts (K3), at layout size, with fewer macros on each net than at full size. The other nets at full size were not split.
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
     - A t/q pass takes 2 (l + 3) k term cycles per block instead of 2 l k. The other passes, which took more than their term cycles back to back (at W64 full 650.5 cycles against 512 for a digit pass and 778.5 and 810.5 against 768 for the extensions), now run at them.
     - The aux term and the two parts of the signed quotient each take a term cycle. The gap was traced with stage counters bound to ``rp_bconv_ctrl`` in the unit testbench: in three digit passes at W64 full the terms waited for a filled block in 457 of 1,993 busy cycles, never for a result row or a scratchpad grant. A block could claim its y buffer only in the last 10 term cycles of the block two earlier, and only within that block's last target (4 term cycles for the digit), while it needs 28 cycles (two sources) to 37 cycles (six) from its claim to its last v. The array now has three y, key and v buffers, taken in turn, and back to back every pass of ``make perf-bconv-w64`` runs at its term cycles (768, 768, 448, 896 and 512). ``test_cycles_per_pass`` now fails when a pass runs above its term cycles back to back, and it failed on the RTL with two buffers. The y and key buffer RAMs grew by half, to 384 and 192 rows of 4,096 bits at W64 full. At W64 layout the array meets the clock by +23 ps by the synthesis estimate with layout buffering (+7 ps before), and its bare netlist misses by -5,156 ps on the high bit of the front control word that selects the v register a lift writes in every column, one inverter of fanout 47 (-2,131 ps before, on the scratchpad grant net; ``make synth-bconv-w64_layout``). Registered copies of that select in each column would take the net out of the bare netlist; they were not built. One column meets the clock by +3 ps (``make synth-unit-rp_bconv_col``). The full-size synthesis (K14) was made before this change, and the layout of ``rp_bconv_ctrl`` (K3) was made again after it (section Layout results of the results).
   * - K14
     - rp_bconv is not synthesized as a whole at full size. It is synthesized by its parts (``make synth-bconv-parts``).
     - The whole W64 run (``make synth-bconv-w64``) ran out of memory at its limit of 13 GB, after 5.5 minutes at 11.1 GB resident, and the whole W32 run was not made. One column meets the clock by the synthesis estimate with layout buffering at both full sizes (``make synth-bconv_col-w64``: 96,494 cells, +3 ps; ``make synth-bconv_col-w32``: 33,977 cells, +7 ps), as does ``rp_bconv_ctrl``, the array without its columns and with the result rows of ``rp_bconv_result`` (``make synth-bconv_ctrl-w64``: 71,436 cells, +181 ps; ``make synth-bconv_ctrl-w32``: 68,501 cells, +174 ps). By its parts the array comes to about 6.2 million cells at W64 full (64 columns) and 4.4 million at W32 full (128 columns). The parts were synthesized on the final RTL (``a9b8cd2``), and the bare netlist of ``rp_bconv_ctrl`` misses the clock on unbuffered nets (K8).
   * - K15
     - Three files stand past the split of about 600 lines of logic: rp_twf.sv (625), rp_cmd.sv (623, 577 before the wiring of the hoisted rotations) and rp_scale_store.sv (674, 622 before the slot regions of the integer tables), with rp_dma_store.sv at 581. Lines of logic are counted here as the non-blank lines that do not begin with a comment, assertions included (``grep -v`` of blank and ``//`` lines). They were not split again in this release.
     - The table walk, the table ring and the seed fetch of rp_twf, the front (``rp_bconv_front``), the term sequencer and the result rows of the conversion array, the operand geometry of rp_cmd_decode and the read and write issue of rp_dma_port are in files of their own. The micro-operation table of rp_ew and rp_auto is the module rp_uop_table, and the registered scratchpad request of rp_ew, rp_auto and rp_bconv is rp_spad_req_reg. rp_bconv_ctrl.sv, at 660 lines before, keeps 440, and rp_bconv_front.sv holds the other 302 (pass intake, read issue, read return and the front control words). The split changes no logic: on both layout builds and both full-size builds the synthesized netlist of ``rp_bconv_ctrl_syn`` is the same file as that of the RTL before the split once the instance path ``u_ctrl.u_front.`` is read as ``u_ctrl.``, and on both layout builds the netlists before and after were each proved equal to their own RTL by the equivalence checker. A direct check of the RTL before the split against the netlist after it left 1,162 registers without a partner and gave no answer in 1,200 s. These checks were run by hand and are not a make target. The walked job queues of rp_cmd and their walkers are the module rp_cmd_walkers, and the step table of the conversion programs is the package rp_cmd_step_pkg, which leaves rp_cmd_program.sv at 308 lines.
   * - K16
     - Verilator lint of a full-size build needed 6.4 GB and 7 minutes (W32) or 8.8 GB and 9 minutes (W64) before the mapped multipliers. It was not measured again for this release.
     - ``make lint`` runs the two full-size Verilator lints one after the other on a lock (``flock``). The C++ of the exactness configuration fell from 492 MB to 108 MB with the mapped multipliers, so the lint is expected to need less, but the machine never had the 12 GB free that the measurement asks for. Verilator reports circular combinational logic (UNOPTFLAT) only in rp_auto_net and rp_auto_ctl. The loops of rp_dma_xor and rp_csr_count were false ones and are gone, and no model built for this release reported the term count of rp_bconv (section `Simulation speed`_).
   * - K17
     - Closed. The exactness target over 10^5 coefficients per Table 1 set and command was met on one set only, because the count ran on the conversion path at 150 to 700 cycles per second with Python driving it.
     - The count now runs from files as a compiled Verilator program with no public signals, with Python only before and after it (``make test-exact-count``). On commit ``f88d442``, which holds the final RTL of main (``7f3d9a8``), every set of both configurations reached 100,352 coefficients per command with none wrong outside the guard band and none inside it beyond the off-by-one, 45.1 million cycles in 21 minutes with three runs at a time, at 5,890 to 8,420 cycles per second on W64 and 19,840 to 29,060 on W32. An earlier count on commit ``b8e162a`` gave the same counts (section `Exactness results`_ of the results). The path testbench stands in for the expansion of rp_cmd, covers the coefficient domain only and models no ECC, so the top-level share of 3,072 coefficients per command stays in CI (``make test-exact-ci``).
   * - K18
     - On W32 layout the key generator supplies the regenerated half at the 64 bytes per cycle of the target with no margin, because a row holds 64 bytes and the writer puts at most one row into the scratchpad per cycle. ``test_rate_seeds`` (the stream seeds of generators 20 to 31 at both worst primes, 24 runs, ``make test-prng-w32_layout``) gives 64.0 at the lowest. 23 runs write their 2,560 rows in 2,559 cycles, and the run of seed 20 at the 31-bit prime waits one cycle for the last row of its second chunk. Before the change below, 3 of the 24 runs gave 63.75, 63.8 and 63.9.
     - The write times of the unit testbench placed the idle cycles after the first and after the twelfth chunk of a stream. All twelve streams take their first chunks within twelve cycles, so a second chunk that needs more of its stream than the first can complete after the writer is ready for it (8 idle cycles). The thirteenth chunk starts only when a stream has finished its first. A stream became free a cycle after its chunk completed, so a chunk that completed in the cycle of its boundary cost a whole permutation (11 idle cycles), and in the third run the thirteenth chunk needed seven blocks where the first needed six (6 idle cycles). The writer now takes the rows of a head chunk whose words are kept once a stream has written its first row, and a chunk is complete in the cycle its last words are written, so its stream takes the next job at a boundary in that cycle. From the operation to the last event the runs that gave 63.75, 63.8 and 63.9 end 12, 8 and 7 cycles sooner, and the other 21 one or two cycles sooner. The first chunk of a stream is still taken only when complete, and the remaining idle cycle is that of the second chunk. The change gives each W32 sampler a 4,096-bit select between its two chunk buffers. The synthesis step of ``make pnr-prng_sampler-w32_layout`` gives 31,346 cells and a layout estimate that meets the clock by 72 ps (31,014 cells and 105 ps before the change), and that of ``make pnr-prng_sampler-w64_layout`` 30,152 cells and 310 ps (30,121 and 16 ps before). The whole unit (``make synth-prng-w32_layout``) synthesizes to 622,159 cells with a layout estimate that meets the clock by 81 ps (609,082 cells and 125 ps before the change). Its bare netlist misses the clock by 121 ps on the path from a core's round counter through the job handshake to the key walk of the sequencer (by 343 ps before, on a chunk-buffer write). The layout runs of rp_prng_sampler in the results were made before the change and were not repeated, and the full-size builds were not synthesized again.
   * - K19
     - Closed. A key-record read waited up to 199 cycles behind table reads and a key stream.
     - Each read client of the key port has a reserved share of the 32 reads (doc/interface.rst, Key port reads). A record read now waits at most 3 cycles in ``test_stream_clients`` and 15 in ``test_records_mid_stream`` (``make test-dma``). While a record read waits, its reserve rises to 24, and table reads then waited up to 382 cycles in the unit test; a record read beside a running stream at the top level was not measured.
   * - K20
     - Mostly closed. The lane work of a limb-wise command that issued behind a ksw or auto queued behind the lane micro-operations that the key-switching program had pushed before it, so in ``test_sets_mid_ksw`` the ntt and the add reached the lanes 17,224 to 17,230 cycles (W64 layout) and 11,957 to 11,963 cycles (W32 layout) after their issue, and behind an auto 16,570 to 16,573 and 13,780 to 13,786 cycles. Transforms and element-wise commands now have a job queue, a walker and a lane queue of their own, and the lane controller takes the walked queue's head whenever the program's next lane step waits, alternating the two while both have work for the same sub-unit. The ntt reaches the lanes 4 cycles after its issue on both layout builds, behind the ksw and the auto, and the add 3,571 (W64 layout, 3,647 in an earlier record that its own tree no longer gives) and 3,648 (W32 layout) cycles after its issue behind the ksw and 2,096 and 3,516 behind the auto (``make test-ksw-<build>-test_sets_mid_ksw``, ``-test_sets_mid_auto``). Both now fail if they reach the lanes after the last lane micro-operation of the key switch. The ksw target takes 18,543 cycles with w = 24 on the RTL of this release (``make test-ksw-w64-test_ksw_target_w24``), and took 18,962 with the two lane queues before the third conversion buffer and the transform tile issue were merged. What remains is the wait of a walked transform behind the program transforms that the transform engine has already taken, at most three (design review LQ3): behind the ten INTTs of a modup the ntt of ``test_lanes_engine_backlog`` ends 3,113 cycles after its issue against a bound of 2,995 on W64 layout, so that test fails there (2,810 against 2,989 on W32 layout, a pass).
     - The add needs the element-wise sequencer while the key switch keeps the transform engine busy. It waits until the program's head has no transform ready or for at most 2,048 cycles, and then for the engine to drain the transforms it holds, at most three of the key switch's (microarchitecture, section Lane queues). A shorter wait would cut the lanes' runs into more hand-overs (design review LQ1). On W64 layout the largest auto that fits beside the other set's four handles (l = 2, c = 2, dnum 2) still pushes its whole program within 281 cycles of its issue, so ``test_sets_mid_auto`` there checks the waits and the lanes but cannot check the overlap with the program's pushes. The tests read handshakes inside rp_cmd and rp_lane_ctrl and follow each command by the context it issued into.
   * - K21
     - With an evaluation-domain source the ksw target of 19,968 cycles is met with g = d = 3 and a window of 24 (18,543 cycles) or 9 (18,476) limb-digits, and missed by the shapes of design review KS1 and KS2 at the same parameters: 24,566 cycles with w = g' = 3, 23,288 with g = 1 and 21,004 with g = 2, each with w = 24 for g < d (``make perf-ksw-shapes`` on the RTL of 9a20025, two cycles each above the runs before the two set-up cycles of ksw and auto). The three cases fail and are listed in dv/known_failures.txt.
     - The causes were traced in these runs by the stage counters of the conversion array, bound to ``rp_bconv_ctrl`` from ``dv/unit/bconv/bconv_trace.sv`` (``UNIT_ARGS`` with ``--source dv/unit/bconv/bconv_trace.sv``), which print the hand-over, the done and the waits of every pass. With w = g' = 3 the window holds the key digits of one position, and that space returns only when the position's inner product completes. The key stream of the next position starts then, so the array was idle for 1,752 to 1,760 cycles before six of the eight inner products, about the 1,536 beats of the streamed half and 200 cycles of latency, and each inner product took 635 to 982 cycles. With g below d every group after the first adds a step in series: its digit pass overwrites the raised digits that the last inner product of the group before reads, so it follows that inner product, and the group's first inner product then waits for the forward transform of its first position. The array was idle for 1,020 and 991 cycles (g = 1) and 1,007 cycles (g = 2) after these digit passes of 820 cycles, about 1,800 cycles between the last inner product of one group and the first of the next. A group of one digit also reads 5 rows per block for 8 term cycles, so its inner products are bound by their reads. Neither cause is a unit at its limit in the RTL, and the host rule for g and w is given in doc/interface.rst (section Scratch and window): g = d and w >= 2 g. A probe outside the suite ran the same ksw with g = 3 and w = 2 g = 6 in 18,876 cycles, within the target (``ksw_shape(dut, 3, 6)`` of ``dv/tests/test_perf.py`` on W64 full, seed 1). The third conversion buffer (K13) took 611 cycles off w = 3, 2,091 off g = 1 and 949 off g = 2.
   * - K22
     - The bare synthesized netlist of rp_auto misses the clock on the registers that drive the pins of one row buffer slice of 23 macros. The worst is the fill count copy of a slice, at -1,047 ps at W64 full (``make synth-auto-w64``), -1,052 ps at W32 full (``make synth-auto-w32``) and -924 ps at W64 layout (``make synth-auto-w64_layout``), where the path from the grant input (``spad_rsp_i``) to a read address pin follows at -744 ps. The estimates with layout buffering meet the clock by +115, +133 and +191 ps.
     - The read side is restructured, so the grant no longer reaches the read-address pins of every macro (184 at full size) through one select (-20,957 ps at W64 full, -21,286 ps at W32 full and -1,942 ps at W64 layout before). Each slice of up to 8 banks keeps its own copies of the read pointer, of the entry of the pending write and of a pending-write flag, so the grant selects between two registered addresses in each slice, and the read enable is registered a cycle ahead. The buffer is therefore read in more cycles than before (not measured). The write side was sliced in the same way against the fill count path (-34 ns). The layout runs of rp_auto (K3) were made before both changes. The cycles per limb are unchanged (``make perf-auto-w64``).
   * - K23
     - Closed. The proof of the scoreboard assumed that a waiting candidate's footprint stays the same for one cycle before it issues, because rp_cmd_sb registers its conflict comparison while rp_cmd_decode recomputes the footprint every cycle. Without the assumption a depth-8 bounded check found an issue whose footprint changed in the issue cycle.
     - rp_cmd_sb now also registers the compared footprint, with its invalid ranges and handles cleared, and issues only in a cycle whose footprint equals it (assertion ``issue_as_compared``). ``make formal-cmd_sb`` proves the issue order without the assumption, unbounded by induction at depth 6, and fails with the equality taken out. Descriptor to issue stays at 8 cycles (``test_latency`` of ``make test-cmd``). The decoder no longer indexes the set mask with the set number of a handle that is not resident, whose unknown value had made the new comparison unknown in simulation.
   * - K24
     - Closed. 15 of the 38 bound FIFO, queue and credit points were unhit in CI after two rounds of top-level queue tests.
     - The rp_cmd and rp_dma unit coverage runs now carry the cover-point binds, because only a unit testbench can hold one consumer or one bus channel. ``make cov-test-cmd`` fills the auto, conversion, register and lane queues (the register and lane cases on the W64 full configuration, whose key groups and rows they need), and ``make cov-test-dma`` fills the three client read trackers, the ct client's AW FIFO and the key port's order and load-completion FIFOs. Six points are waived because their queues cannot fill by construction: the key and key-generator queues, because the conversion queue fills first (assertion ``stream_queues_open`` of rp_cmd), the ct store's read tags (``tags_within_latency``) and write responses (``resps_within_credits``), the ct W order FIFO, which holds at most 38 of 40 (``wq_within_sources``), and the tracker of the ct port's second reader, whose read request is tied to zero. Each of the four assertions checks its bound in every simulation; none is proved formally. ``dv/coverage/known_misses.txt`` holds no bound point.
   * - K25
     - Closed. Data corruption in the keyed error stream of seed 6 with backpressure: the store after ``ksw h22 h37 key=0x40000000 dnum=3 g=1 w=2 scratch=h42@640`` (#68) wrote a wrong word, and the assertion ``twiddle_read_address`` of rp_ntt_core fired. The same happened on the previous release.
     - The build pointer of rp_twf stayed at the last table built while the chain stepped past skipped transforms, so after 16 or more skipped entries it fell a whole queue behind, and the core took the next real limb's table as built and read stale twiddles. An idle bulk now reports the chain's entry, and the assertion ``build_within_queue`` bounds the pointer. ``test_errors_skips_before_ksw`` (24 skipped transforms before a ksw, ``make test-err-w64_layout-test_errors_skips_before_ksw``, in CI) fails without the fix and passes with it, and seed 6 passes on both layout builds.
   * - K26
     - CI is above the half hour on 8 cores that it aims at, and above the 100 minutes of CPU time and 20 minutes on 8 cores that were set for ``.ci/run`` with the integer-path cases. ``.ci/run`` of f348b04, from a fresh clone with an empty home folder and alone on the machine, took 36 minutes 13 seconds and 271.2 minutes of CPU time (15,786 s user, 486 s system), 1,471 passed and 0 failed. Against the run of 6527169 (27 minutes 5 seconds, 201.9 minutes, 1,271 passed) it adds the tile link unit's rings, two of them under coverage, six multi-tile runs of partitioned sets, the link proof and twelve mutant rows.
     - The mutant runner now adopts the simulations of a killed row and reaps them, so the step timing counts them. CI runs each case once, and its repeats on another build, simulator or RAM model moved to ``make test-full`` (the test plan in doc/verification.rst gives the target of each): the macro-model runs of eleven unit testbenches, the five random-start cases on the simulator, ``test-prng-w64_layout``, ``test-prng-one-w32_layout``, ``test-auto-unit-w32-16``, and on W64 layout ``test_registers``, ``test_ksw_ecc_error``, the modup, moddown and tqscale sweeps and ``test_scale_checks``. These 25 steps took 563 s of CPU time when measured one at a time on 9a20025. A mutant row listed in ``dv/mutants/first_kills.txt`` runs first the test that killed it, and its whole target only when that test does not, which took all rows from 1,028 s to 921 s. The estimate was about 146 minutes, and about 156 with the integer-path cases, against the 168.9 measured with them. The rest of the CPU time is in cases that run once, chiefly the W32 layout cases under coverage (about 1,900 s with their model, at about twice the simulator's CPU time), the 35 design review cases (1,197 s for 34 of them), the unit coverage runs (1,465 s) and the W64 layout key-switching cases (about 750 s). Running on the simulator those coverage cases that hit no line or cover point of their own would need the coverage of each run, which was not measured.
   * - K27
     - rp_cmd_fifo can show empty for one cycle while it holds words: a word pushed while a RAM read is in flight goes to the RAM.
     - A loss of throughput in every command queue and the fetch buffer, not of data; proved as a one-cycle gap at most (``make formal-cmd_fifo``).
   * - K28
     - rp_dma_rowbuf, rp_bconv_col, rp_cmd_ksw_uop and rp_cmd_ksw_klss have clock or reset inputs that only their assertions use.
     - Their assertions need a clock and a reset for their bookkeeping. Moving them into bound checker modules would remove the ports; not done.
   * - K29
     - Mutant M62 (rp_mont, ``>=`` to ``>`` in the block placement) survives and is waived. Its equivalence proof did not finish in 900 s.
     - By reasoning it places the blocks of one weight two rows higher, inside the row count and apart from every block they overlap, so the sum is unchanged. With M43 the table holds two waived rows, the most it may.
   * - K30
     - Closed. The architecture changes of this release had no review round of their own.
     - They were reviewed the same way as the plan (two conversion passes in flight with two constant slots per context, the separate walker of loads and stores, the shared key-stream walk and the read shares of the key port), which gave the design review rows RV1 to RV3, each with its test in ``dv/tests/test_review.py``.
   * - K31
     - The full-size builds were not synthesized as whole tops.
     - A whole full-size top would take more than rp_bconv at W64 full alone, which ran out of the 13 GB that one run may take on the shared machine (K14). Every unit of both full-size builds was synthesized one at a time, rp_bconv by its parts, and each row of section Synthesis results names the commit of its RTL. rp_cmd and rp_dma at full size now carry 16 contexts and the key port's 64 load slots (``make synth-cmd-w64``: 152,613 cells, +7 ps; ``make synth-dma-w64``: 373,501 cells, +2 ps, both by the estimate). Both layout-size tops were synthesized whole on the release merge 7f3d9a8: W32 layout (``make synth-w32_layout``: 1,540,225 cells, +3 ps by the estimate, 190 s with two threads and 4.4 GB) and W64 layout (``make synth-w64_layout``: 2,214,432 cells, +52 ps, 420 s with one thread and 6.5 GB), section Gate-level results of the results.
   * - K32
     - Closed. Random-start runs on the coverage model of W32 layout fired assertions at time 0, before the testbench drove the reset: with the old harness and seed 1, ``test_load_store_roundtrip`` met 143 assertion failures at 0 ps in rp_cmd_ctx, rp_csr_count, rp_prng, rp_bconv_col, rp_ntt_core, rp_scale_store and rp_spad_arb, although the test passed its own checks.
     - The testbench started its clock and wrote rst_ni in its first coroutine, so under Verilator the port and the flops began from random values and the first clock edge reached the design before the reset. The harness (``dv/tb/rp_tb_top.sv``) now passes no clock edge to the design until rst_ni has been low at a falling clock edge, and drops the design's reset there, so every flop is reset before its first clock edge. A first version that only held the reset from time 0 removed the failures at 0 ps, but ``write_in_range`` of ``rtl/rp_ram_1r1w.sv`` line 200 still fired at the first clock edge with seed 1, because the RAM wrappers have no reset input: their range assertions (``rtl/rp_ram_1r1w.sv`` lines 200 and 202, ``rtl/rp_ram_sp.sv`` line 202) cannot be disabled in reset, and ``low_half_cancels`` (``rtl/rp_mont.sv`` line 308) has no ``disable iff`` either. With the final harness ``test_registers`` and ``test_reset_mid_traffic`` passed with seed 1 and ``test_registers`` with seed 3 on a coverage model of W32 layout, and ``make test-top-w32_layout-test_registers``, ``make test-rand-w32_layout-test_reset_mid_traffic-s1`` and ``make test-top-w64_layout-test_halt_drain_reset`` passed on the simulator. The five cases passed with seed 3 on the first version; CI runs them with seed 3 (``make cov-vrand-w32_layout-<case>``) beside the simulator's seed 1. The other tests were not rerun on the final harness.
   * - K33
     - Closed. At 500 cycles of read latency the key stream of a ksw whose window holds the whole key reached 0.938 beats per cycle on W64 layout (768 beats), against the 0.98 that the ``ct`` port keeps (design review RV1).
     - A chunk slot of the key port's load engine was held until the last row of its chunk left the buffer, about 521 cycles at 500 cycles of latency and longer while rows waited for the scratchpad, so its 32 slots ran out before the stream's 32 reads (measured by a probe of the engine that is not committed). The key port's load engine now has 64 slots (``DMA_STREAM_SLOTS``), and the stream reaches 0.990 on W64 layout and 0.998 on W32 layout (``make test-review-<build>-test_review_stream_rate_500``, in CI on W64 layout). The ``ct`` port keeps 32 slots and its figures. rp_dma grows from 58,249 to 71,862 um^2 at W64 layout and from 56,874 to 70,531 um^2 at W32 layout (``make synth-dma-<build>``), with estimates of +130 and +10 ps.
   * - K34
     - Behind a ksw, a command on another set can still wait past 64 cycles in two cases that no test covers: a ninth conversion or key switch in flight waits for one of the eight contexts that have conversion constant slots (``RP_CONV_CTX``), and a command behind 15 commands that have not retired waits for the fetch window of 16 (``RP_CMD_AHEAD``) until the oldest retires.
     - The command unit now has 16 contexts, of which conversions take the first eight, so the case of design review RV2 (seven loads behind a ksw, then an ntt on a third set) starts the ntt 7 cycles after the last load on both layout builds, against 301 and 237 cycles with eight contexts (``make test-review-<build>-test_review_eighth_behind_ksw``, in CI on W64 layout). rp_cmd grows from 125,779 to 144,104 cells at W64 layout (``make synth-cmd-w64_layout``, estimate +19 ps). Conversion constant slots for 16 contexts and a fetch window and retirement queue of 32 were not built.
   * - K35
     - Closed. The synthesis estimates of the full-size units were measured with the earlier port constraints and with 128-word 1R1W arrays in fakeregfile_128x64.
     - Every full-size row of section Synthesis results was synthesized again with the port delays on the virtual clock that follows the clock tree and with a 128-word array on two rows of fakeregfile_64x64, and the estimate meets the clock in every row. With the port delays on the virtual clock synthesis no longer credits the inputs with the tree's depth, so the estimates of input paths fell (rp_scale at W64 layout from +196 to +29 ps on the old mapping).
   * - K36
     - The range assertions of the RAM wrappers (``rp_ram_1r1w``, ``rp_ram_sp``) and ``low_half_cancels`` of rp_mont carry no reset term.
     - The wrappers have no reset input. The assertions hold because the top-level testbench gives the design no clock edge before its reset, which also ended the time-0 failures of the random-start runs (K32); a harness that clocks the design before reset would see them fire.
   * - K37
     - Verilator models built through the cocotb runner make every signal public, so arrays written in loops are committed element by element on every clock. 15 single-instance arrays of this kind remain in rp_lane, rp_bconv, rp_ew and rp_scale.
     - The stage lines of the lane slice and the delay line of the conversion column, the largest of them, are now packed arrays (section `Simulation speed`_). The rest were left, because at the top level the Python testbench, not the model, takes most of the time.
   * - K38
     - Closed. The equivalence job took the unknown values of the RTL reference as don't-care for the whole unit once the reference writer listed any, so a pass said only that the netlist agreed with the RTL wherever the RTL's value was known.
     - The flop FIFO now reads its entries as an AND-OR, so a read pointer past the depth of a FIFO that is not a power of two deep (40 and 42 in rp_dma) reads zero rather than an unknown word. Its assertions are unchanged, and ``make test-fifo``, ``make test-dma``, the rp_dma mutant rows and the two FIFO proofs pass. Every equivalence job now requires the netlist to match every unknown value of the RTL, and rp_dma is decided in 67 s at W64 layout and 79 s at W32 layout (``make equiv-dma-<build>``), where it had found no answer in 20 minutes. The unknowns that the reference writer still lists are the defaults of case and if chains that a later select masks, an index of rp_dma_read_issue that only constants drive, an index of rp_ntt, and full and parallel cases of rp_scale_store. No unit needs them taken as don't-care: every run of the layout table passed with them required to match, the runs of rp_prng_seq among them, which were checked with the earlier setting before they were made again on the final RTL.
   * - K39
     - A transform on another set waits behind the program transforms that the transform engine has already taken (design review LQ3). In ``test_lanes_engine_backlog`` an ntt of one limb on set 1, written 200 cycles after an evaluation-domain modup of 10 Q limbs on set 2, ends 3,113 cycles after its issue on W64 layout against a bound of 2,995 (977 alone, ``make test-review-w64_layout-test_lanes_engine_backlog``), so that case is a known failure there. On W32 layout it ends 2,810 cycles after its issue, within its bound of 2,989. Before the program queue was held back the figures were 7,561 (W64 layout) and 9,830 (W32 layout), and 10,741 on W64 layout with one lane queue.
     - A candidate of the program lane queue is dispatched only while its sub-unit holds fewer than three micro-operations that have not completed, so a walked transform waits behind at most three program transforms. A limit of two meets the bound by the same reasoning but took the ksw target from 18,962 to 22,215 cycles, above its 19,968, so three was kept.
   * - K40
     - Closed. hoist and hrot, the hoisted rotations that share one ModUp, were specified and not built, so the block retired both opcodes INVALID (OPCODE).
     - Both commands are built in rp_cmd: decode, checks and the raised handle in the handle table (``rp_cmd_decode``, ``rp_cmd_compose``, ``rp_cmd_check``, ``rp_cmd_geom``, ``rp_cmd_handles``, ``rp_cmd_retire``), and the two programs in the key-switching sequencer (``rp_cmd_ksw``, ``rp_cmd_ksw_loop``), on the existing micro-operations of rp_auto, rp_bconv and the lanes, which did not change. Every case of ``dv/tests/test_hoist.py`` but the target passed on both layout builds where it runs (``make test-hoist-w64_layout``, ``make test-hoist-w32_layout``), ``test_hoist_n16_region`` passed on W64 full and W32 full, and the hoisted seeds of the error streams passed on both layout builds (``make test-err-<build>-test_errors_seed8_hoisted``, ``-test_errors_seed9_hoisted_backpressure``). The target run passed on W64 full (``make perf-hoist-w64``: 63,512 cycles against 75,878 for the hoist and four hrot, 14,752 against 15,974 for one hrot alone) and on W32 full, where its figures have no target (``make test-hoist-w32-test_hoist_target``). The set-up of every ksw and auto takes two cycles more, and the ksw target moved from 18,543 to 18,545 cycles (w = 24) and from 18,476 to 18,478 (w = 9) on the programs before the final merge. The cover point of a hoist that retires ECC_ERROR is hit only by ``test_hoist_ecc_source``, which runs outside CI, so it is a known miss of the coverage report.
   * - K41
     - Closed. ``test_ring_wrap_and_stall`` of the transform testbench failed on W64 full and W32 full, where no target ran it, with "the ring never filled during the stall".
     - The case ran limbs of N = 2^10 to 2^12 on every build. Their tables, 2,944 words each way, wrap the 640-word twiddle ring of the layout builds several times, but on the full-size builds they come to 377 words (W64) and 193 words (W32) against rings of 1,152 and 640 words, which hold the N = 2^16 table. The ring neither wrapped nor filled (at most 312 of 1,152 words in use during the stall at W64 full), and by reasoning it cannot fill with such limbs, because the queue of 16 transforms holds at most 1,040 and 528 table words of N = 2^12. The transforms themselves were exact, and the RTL was not changed. The case now raises its sizes from 2^12 until the tables of its stream make twice the ring (2^13 to 2^15 on the full-size builds, 2^10 to 2^12 on the layout builds as before), checks that each stream wraps the ring, and stalls the scratchpad for at least 3,000 cycles and until the ring has been full for 500, because at W64 full the factory needs about 4,600 cycles to fill an empty ring. It passes on all four builds: W64 layout (``make test-ntt-test_ring_wrap_and_stall``), W64 full and W32 full (``make test-ntt-full-w64``, ``make test-ntt-full-w32``) and W32 layout (``make test-ntt-w32_layout``, every transform case in one simulation, 103 s, in the extended set). ``make test-ntt-full`` runs every transform case on both full-size builds in the extended set.
   * - K42
     - Closed. Few top-level cases checked that a command writes no row outside its destination and scratch regions. Only the rotation cases of ``test_hoist.py`` (``test_hoist_c1_coef`` to ``test_hoist_c3_eval``) loaded a guard handle on the rows after the last scratch region.
     - Every top-level test now checks the rows outside the regions of the commands that the model executed, at its end and in every ``Env.check``, without asking for it (section Scratchpad rows outside the regions). The guard handles of the rotation cases stay. With the check, M100 (applied by hand to a copy) fails ``test_hoist_in_flight`` on W32 layout, which it survived before: rows 3,584 to 3,711 lost the pattern after four hrot commands whose scratch regions start at rows 768 to 2,880. With the check, 96 of the 101 top-level CI targets of W64 layout passed, at least one of every test file (every ``test-top``, ``test-scale``, ``test-hoist``, ``test-ksw``, ``test-err`` and ``test-auto`` target and 30 of the 35 ``test-review`` targets), and so did ``test-top-w64-test_registers``, ``test-top-w64_layout-test_load_store_roundtrip-macros``, ``test-top-w32_layout-test_arithmetic-macros``, ``test-vtop-w32_layout-test_registers``, ``test-rand-w64_layout-test_arithmetic-s1``, ``test-queue-w32_layout-test_short_command_burst`` and ``test-err-w32_layout-test_errors_seed6_keyed_backpressure``. The other targets of CI, the coverage runs and ``make test-exact-ci`` were not run with the check.
   * - K43
     - The smallest integer passes do not run back to back at their term cycles in the conversion array: a fast floor of one source to k_a = 2 takes 525 cycles per pass against its 512 on W64 layout, and a Shenoy-Kumaresan of one source to one Q prime 903 cycles against the channel-wait bound of 845 on W32 layout (``test_bconv.test_int_small_blocks``, a known failure on both layout builds, ``make test-bconv-<build>``). The passes of the target shape (l = 6, k_a = 7) run at exactly their term cycles.
     - The fast floor's last target has 4 term cycles, so a block's claim window is short and the next block is not filled in time (traced with the stage counters of ``bconv_trace.sv``). For Shenoy-Kumaresan, a block claims its buffer only once its own channel's v is ready, so the next block is sometimes not filled when the look-ahead wants it (reasoned, not traced). An earlier claim made two buffer assertions fire and was not kept. No data is wrong. No assertion failure or ``$error`` was reported in any of the 19 cases of ``make test-bconv-w64_layout``, ``make test-bconv-w32_layout`` or their coverage runs on the RAM macro models of CI (``make cov-test-bconv-<build>-macros``), the known failure included.
   * - K44
     - Closed. The units whose RTL the integer path changed (rp_bconv_col, rp_bconv_ctrl, rp_scale, rp_csr and rp_cmd among them) were laid out again on the final RTL under the port budgets of section Layout results of the results, and each routed netlist was proved equal to its RTL (``make pnr-<unit>-<build>``, ``make equiv-<unit>-<build>``). The full-size synthesis rows of those units (``make synth-units``) were not made again.
     - The matrix address sum of rp_scale_store, the set-up add of rp_cmd_program and the channel adder and centring compare of each conversion column meet 360 MHz at both corners in those layouts.
   * - K45
     - The runner counts a failed assertion or ``$error`` only when it can read the simulator's message in one of the forms given in ``tools/README.rst``. A message in another form is caught only through the simulator's exit status, so it is not seen in a run where a readable failure also explains that status. Under Verilator a failure is placed within 1 ns after its printed time, which holds only for modules whose time unit is 1 ns or less.
     - Every line that opens as an error or fatal message of either simulator and cannot be read fails the run, so only a message that does not open that way can be missed. The forms were read off a small design with a concurrent assertion, an immediate assertion, ``$error`` and ``$fatal``; other run-time errors of the simulators were not probed. Every module that the runner compiles under Verilator has a time unit of 1 ns.
   * - K46
     - At 500 cycles of latency, four back-to-back loads of images that start 64 m bytes past a 4 KiB boundary (m = 1, 5, 11 and 15, one per image) reach 0.975 beats per cycle at the port and 0.968 by PERF_DMA_CT_BUSY in 260 read bursts on W32 layout and on W64 layout, against 0.98. Their stores reach 0.999 at the port and 0.998 by the counter on W64 layout, and 0.996 and 0.994 on W32 layout (``make test-top-w32_layout-test_dma_rate_offset``, ``make test-top-w64_layout-test_dma_rate_offset``). W64 full (``make test-top-w64-test_dma_rate_offset``) was not run on this RTL.
     - Each image of 1,024 beats is 64 chunks and takes 65 reads, so the loads are held by the read count as in K47. The counter figure also carries the descriptor reads and records of the commands. The store rate on W32 layout is below that of 4 KiB-aligned stores (0.999), and the cause of its pauses was not traced.
   * - K47
     - Loads of images that start 64 m bytes past a 4 KiB boundary, with m mod 16 not 0, stay below the 0.987 beats per cycle of aligned images at 500 cycles of latency. Four polynomial images of four limbs at N = 2^12, loaded back to back, reach 0.981 to 0.982 for m = 1, 7, 15 and 42 on W64 full (``test_dma.test_rate_offset`` of ``make test-dma``, held to 0.982, a known failure). In the same testbench W64 layout gives 0.981 to 0.982 and W32 layout 0.975 to 0.977, with stores of 0.999 to 1.000 and 0.996 to 1.000 (``RP_CFG_SEL=2 make test-dma UNIT_ARGS='--seed 1 --param CFG_SEL=2 --testcase test_rate_offset'``, and 3 for W32 layout). W32 full was not run in the unit testbench.
     - An offset image needs one read more than its chunks, and a read carries at most 16 beats inside one 1 KiB block. A contiguous run of c chunks therefore takes c + 1 reads, so the 32 reads in flight carry 15.88 beats on average at c = 128 (W64 full) and 15.75 at c = 64 (W32 layout and the top-level case, K46), short of the 16 that the read loop needs at one beat per cycle (reasoned from the read count, the loop measured). The load buffer does not limit these loads: with 64 slots the probe found buffer room in every cycle in which a read was free. Within 32 reads of at most 16 beats no cut of the image removes the extra read.
   * - K48
     - The unit layouts stand for the joined block only as far as their port budgets do (section Layout results of the results). The wire between two units is given 0.05 T (139 ps), and no layout of the whole top has measured it (K3). The skew between the trees of two units is not budgeted, since the router times each unit's ports against one of its own register clock pins. The load select of rp_prng between its sequencer and the loads of its cores and samplers is given 0.05 T, and its split of the core boundaries is taken out of the wire share. The full-size synthesis rows (``make synth``) and the gate-level netlists (K3) were made under the earlier port delays of a third of the period on every port and were not made again.
     - A virtual clock that follows the tree takes its soonest arrival over both corners as its early latency and the slow corner's as its late one. Timed against it, the layouts of rp_ew, rp_bconv_ctrl, rp_bconv_col, rp_spad and the rp_prng sampler and writer missed hold at the fast corner by up to 161 ps, and rp_bconv_ctrl setup by 106 ps at the slow corner on a path from port to port. A tree held to 50 ps of skew, and one built without insertion delays, changed neither, so the router now times the ports against the clock at a register's clock pin, which follows the tree in each corner.
   * - K49
     - Closed. The layout of rp_spad at W64 layout with the link unit as its eighth requester meets every figure under the same port budgets (``make pnr-spad-w64_layout`` on 79c0019: WC setup +39.6 ps and hold +34.0 ps, BC +211.4 ps and +13.6 ps), and its routed netlist is equal to its RTL. The worst path is still the scratchpad grant from a request input (``req_i``) to a response output (``rsp_o``), now with 39.6 ps to spare at WC, where the earlier RTL with seven requesters missed it by 332.3 ps.
     - The grant stays combinational from every requester's request through the bank arbiter back to each requester. Why the routed path became shorter with eight requesters was not traced; the arbiter's choices over eight ports take whole 3-bit indices where seven did not. A registered grant would give the path a margin that does not depend on the router, and was not built.
   * - K50
     - 51 of the 109 files under ``rtl/`` differ from the output of ``verible-verilog-format`` with its default style, in alignment and line breaks only. No make target checks the formatting. Of the files that composite rescale changed, rp_cmd_program and rp_cmd_step_pkg are formatted, and the others keep their earlier layout.
     - The rows of ``dv/mutants/mutants.csv`` locate their lines by the exact text as drawn, so formatting those files moves most rows out of the table, and the layout runs name the commit of the text they ran on. A formatting pass needs the rows anchored again (line and text) in the same change, and a format check in ``make lint``.
   * - K51
     - A ksw with a decomposed key has no cycle target in the requirements. At the ksw target shape on W64 full it takes 61,700 cycles with w = 3 and 51,188 with w = 6, against 18,749 for the hybrid key of the same shape in the same run (``make perf-klss-w64``).
     - Both halves of a decomposed key are streamed over ``key``, 72 limb-digits of 512 beats at that shape against the 24 of the hybrid streamed half, so the command waits on the key port (busy for 37,292 cycles at w = 6). Key decomposition pays off where dnum is large and the key fits its T primes with few limbs; at this shape it does not.
   * - K52
     - Limb partitioning across tiles is built for basis, load, store, ntt, intt, add, sub, mul, mac, fence and rescale. modup, moddown, tqscale, ksw, auto, hoist, hrot, the int forms and a load with extension A retire INVALID (SHAPE) on a partitioned set, so Table 1's sets that do not fit one tile still run those commands with the limbs that fit at their own N. A tile that never issues a command that its peers exchange in (a fetch error left without RESUME, HALT on one tile, descriptors that differ between rings, or an upstream tile that never comes up) leaves its peers waiting with no report (TP28).
     - The exchanges of the other commands need the capacity direction of ``doc/partitioning.rst``, whose second review left TP30 to TP38 open: bounded digit slots with a credit per slot, several P tiles, partial sums per block of rows and partitioned scratch formulas per command. The READY of a command carries no tag check, so a peer that never opens the command is found only by the host's own time-out.
   * - K53
     - A packet that goes on through a tile can wait up to 2 x 15 + 2 F cycles after its decode while a credit is held (34 cycles at W64 layout), and the link's rate falls below one packet per F + 1 cycles while the scratchpad refuses its grants. The proof of the receive side (``make formal-link``) is bounded at 18 cycles with a grant wait of 4 cycles, so the bound with the arbiter's 15 cycles is checked only by the assertion ``forward_bounded`` in simulation.
     - A stalled row write keeps the row register of the unit's scratchpad port, and one row read of a send can be shown before it. With every grant given the unit injects and forwards one packet every F + 1 cycles (``test_throughput`` of ``make test-link``, which checks the gaps on rings of two to four tiles with no other scratchpad traffic). A deeper proof did not finish: depth 24 stopped at step 15 after 900 s, and an unbounded proof did not converge in about 8 minutes.
   * - K55
     - The routed netlists of the tile link unit (``make pnr-link-w64_layout``, ``make pnr-link-w32_layout``) pass every layout figure, but their equivalence with the RTL is undecided, so ``make equiv`` does not pass whole. ``make equiv-link-w64_layout`` ended without an answer after 843 s (no relation found between the registers), and a second attempt on the same netlist, with the reset named and registers that no reset sets chosen after it, ended without one after 1,148 s; in both, 2,589 to 4,127 registers of the reference stayed unknown. ``make equiv-link-w32_layout`` ended the same way.
     - The unit holds whole scratchpad rows in registers without reset (its row registers, beside the input and staging buffers in RAM wrappers), and synthesis merged or dropped some registers as equal or constant (the checker names 31 merged and 17 constant). The cause of the missing relation was not traced further. Neither attempt changed the RTL or the synthesis; a run with synthesis keeping every register, or the row registers behind the RAM wrapper, was not made.
   * - K56
     - Two bound FIFO points of partitioned sets are hit by no CI run and are listed in ``dv/coverage/known_misses.txt``: the completion queue of the link unit's sends (``u_link.u_tx.u_done_fifo``, 4 entries) and the send queue of rp_cmd (``u_cmd.u_queues.u_queue_link``, 4 entries) never fill.
     - The link unit's coverage runs (``make cov-test-link-w32_layout-t3``, ``make cov-test-link-w64_layout-t3``) fill its READY and send queues, and the single-tile top-level coverage runs leave the link idle. Whether the completion queue can fill was not analysed; the rp_cmd unit cases push at most c sends per rescale pass.
