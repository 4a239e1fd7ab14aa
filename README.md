# Redpoll-FHE

Redpoll-FHE is an RNS polynomial and key-switching engine for RLWE homomorphic encryption, written in
SystemVerilog for one 360 MHz clock in ASAP7. The host writes 64-byte descriptors to a command ring in
memory. The engine fetches them over its `ct` AXI4 port, checks and orders them, expands each into limb-level
micro-operations, and runs them on Montgomery lanes, a two-pass NTT, a basis-conversion array and two 512-bit
DMA ports around an SECDED scratchpad. Each command retires in ring order with a completion record.

```
        csr (AXI4-Lite)              ct (AXI4, 512 bit)          key (AXI4, 512 bit)
              |                             |                            |
          +---+----+   ring, sets   +-------+-------+   micro-ops  +-----+------+
          | rp_csr |--------------->|    rp_cmd     |------------->|   rp_dma   |
          +---+----+                | fetch, checks |              | two ports, |
              | constants           | scoreboard    |              | key stream |
              v                     | expansion     |              +-----+------+
  +---------+   +--------------+    +---+-------+---+                    |
  | rp_lane |<--| rp_lane_ctrl |<-------+       |                  +-----+------+
  | 64 Mont.|   +--+--------+--+    +-----------+----+             |  rp_spad   |
  |  lanes  |      |        |       | rp_scale       |             |  SECDED    |
  +---------+   +--+-----+ ++-----+ | rp_bconv array |-------------+  banks     |
                | rp_ntt | | rp_ew | +----------------+             +--+--+--+--+
                | rp_twf |-+-------+--------------------------------+  |  |
                +--------+              +-----------+                  |  |
                                        |  rp_prng  |------------------+  |
                                        | SHAKE128  |                     |
                                        +-----------+   +-----------+     |
                                                        |  rp_auto  |-----+
                                                        +-----------+     |
                  link in (512-bit flits)  +-----------+                  |
                 ------------------------->|  rp_link  |------------------+
                 <-------------------------| tile ring |
                  link out                 +-----------+
```

## Release

This is release 1.0. Both of its last checks are met:

- the gate-level test passes on the whole synthesized netlists of both layout builds, kept in their
  hierarchy so that a repeated module is compiled once: one limb through load, ntt, intt and store under
  Verilator from a random two-state start, equal to the model and to the RTL's cycle count, and from X in the
  simulator with every valid and ready output of the three ports and the interrupt known at each clock edge
  after reset (`make test-gate-<build>`, K3), on the RTL of ce74f5e, and not repeated since the hoisted
  rotations changed rp_cmd;
- the glue of rp_prng between its SHAKE128 cores and its chunk writer is laid out in rp_prng whole at one core
  of six, its two samplers and a writer of two slots, taken from the build's configuration (`make
  pnr-prng_one-<build>`, equal to its RTL).

Every feature below is built into the RTL of both builds and runs in the top-level tests of CI, and no known
issue is a data corruption or a hang. The exactness target is met on every Table 1 set (`make
test-exact-count`), and every routed netlist that was checked is proved equal to its RTL with unknown values
required to match. The measured figures, each with the make target and the configuration that measured it,
are given below and in `doc/results.rst`. The known issues list every target that is missed, with its figure
and reason. The main ones are the ksw shapes of design review KS1 and KS2 (K21), one limb at N = 2^16 at
8,212.1 cycles against 8,192 (K4), an ntt behind the program transforms of a conversion, 118 cycles past its
bound on W64 layout (K39), and loads on `ct` of images that are not on a 1 KiB boundary, 0.975 beats per cycle at
500 cycles of latency on W32 layout and W64 layout (K46). Layout is made unit by unit and by repeated parts rather
than as whole tops, and the full-size builds are synthesized unit by unit (K3, K14, K31).

Beyond release 1.0 the block runs the hoisted rotations of the later work (commands `hoist` and `hrot`), with
the design review rows H1 to H6 of `doc/design_review.rst` and their tests, and the BEHZ integer-only path
(the int forms of `modup` and `tqscale` on an auxiliary base), with the rows B1 to B5 and their tests, and
composite-scaling rescale (a `rescale` that drops d Q primes in one command), with the rows CR1 to CR6 and
their tests, and KLSS-style key decomposition (ksw and auto with a decomposed key, whose inner product runs over
T primes of the set's auxiliary base), with the rows KD1 to KD8 and their tests. Limb partitioning across tiles, the
last item of the later work, is built for the link, the exchange protocol and partitioned sets with the limb-wise
commands and rescale, with the rows TP1 to TP39 and their tests; the other conversion and key-switching commands
retire INVALID (SHAPE) on a partitioned set (K52), so the later work is not complete. The layout and
equivalence of every unit are made again on its RTL under port budgets that add up across each connection, and
every run passes, but the equivalence of the link unit's routed netlists is undecided (K55), so `make equiv`
does not pass whole. The gate-level runs on this RTL are not yet made (K3, K48).

## Features

The block runs every command on both builds:

- commands `basis`, `load`, `store`, `ntt`, `intt`, `add`, `sub`, `mul`, `mac` and `fence`, with polynomial
  selects for tensor products, on ring dimensions 2^10 to 2^16 chosen per parameter set;
- `modup`, `moddown`, `rescale` (64-bit build) and `tqscale`: HPS basis extension and scaling, exact against
  big-integer arithmetic outside one stated guard band (rescale is exact everywhere), in either domain;
  rescale drops one Q prime or, with its drop field, d primes at once for composite scaling, as d exact
  single-prime passes that give round(x / (q_{l-d} ... q_{l-1})) in the scratch of one rescale plus d - 1 limbs
  per polynomial;
- `ksw`: hybrid key switching of the last polynomial with digit ModUp, the inner product with both key
  halves and ModDown, for any dnum and level of the key, digit groups of g and a key window of w limb-digits
  chosen by the host; the streamed key half arrives over `key` at one beat per cycle and the other half is
  regenerated on chip by six SHAKE128 cores with rejection sampling per prime, with a second chunk buffer per
  core stream in the W32 build;
- `auto`: X to X^k on every polynomial as a gather in the evaluation domain, one row read and one row write
  per row through a butterfly network, followed by key switching;
- `hoist` and `hrot`: hoisted rotations that share one ModUp, as a baby-step giant-step linear transform uses
  them; hoist raises every digit of the last polynomial into a raised handle, and each hrot key-switches X to
  X^k (k = 1 for a hoisted ksw) from it, permuting the raised limbs of one position at a time into a ring of
  two positions on rp_auto, with several hrot on one raised handle in flight together;
- decomposed keys for `ksw` and `auto` (the key decomposition of KLSS): each digit is extended to r' T primes
  of the set's auxiliary base only, the inner product with both key halves runs over T for every key group of
  beta primes, and each group's sums are converted exactly from T back to its own primes before the ModDown, so the
  result equals hybrid key switching with the same key; both halves stream over `key` into one window;
- `modup int` and `tqscale int`: the BEHZ integer-only lift with an input-side modulus 2^e (16 <= e <= 32)
  and scaling by fast floor and Shenoy-Kumaresan, into and out of an auxiliary base A of a parameter set, with
  no guard band; the quotient of each integer pass comes from a redundant channel of the same pass (2^e or
  m_sk) in the conversion array, centred and looked ahead by one block; handles carry an extension (none, P or
  A), so a BFV library lifts and tensors in Q and A with `mul` and `mac` and relinearizes with its own keys over
  Q and P through `ksw`;
- eight resident parameter sets loaded from host-computed tables, any NTT-friendly prime of 20 to 60 bits
  (W64 build) or 20 to 31 bits (W32 build), not only primes of the form c 2^k + 1;
- Montgomery lanes built from 16 x 16 partial products (each a multiply that synthesis maps), 12 stages deep,
  the merged-twist negacyclic NTT and its inverse with twiddles generated on chip from per-prime seeds;
- a basis-conversion array with one multiply-accumulate column per lane, lazy 134-bit (W64) or 70-bit (W32)
  accumulators and a 128-bit fixed-point quotient estimate, fed by constant stores that keep all eight sets,
  with two passes in flight and two constant slots for each of the eight contexts that conversions take;
- a scratchpad of 64 single-port banks with (72,64) SECDED per word, a layout that keeps every access pattern
  conflict-free, error injection and counters;
- two AXI4 manager ports with 32 reads of 16 beats and 40 write bursts outstanding, bursts split at 4 KiB
  boundaries; the key port holds one read each for key records and tables on top of the 32 of its stream, and its load
  engine has 64 chunk slots so that the stream keeps its 32 reads at 500 cycles of latency;
- a handle scoreboard that orders commands on handles, scratch handles, scratchpad rows, memory ranges and
  parameter sets, so every result equals in-order execution, while a transform that reads another's result
  issues behind it in the transform engine; loads and stores walked apart from the other commands, so that
  limb-wise commands on another set pass a key switch during its set-up and while it emits its program; a
  command that has finished frees its context, one of 16, and retires in ring order from a queue of its own;
  per-polynomial poison and error containment;
- partitioned sets: T tiles (2 to 64) on a unidirectional ring of 512-bit flits hold one parameter set, each
  tile its own share of the Q and P primes, and run basis, load, store, the transforms, the element-wise
  commands, fence and rescale (one or d primes) on their own limbs with results equal limb by limb to one tile;
  rescale broadcasts each dropped limb from its owner. The link carries packets of one scratchpad row with
  credits, forwarding ahead of injection and a bubble rule, READYs counted per exchange ordinal, poison per
  packet, a protocol check on a descriptor tag, a ring that goes down as one on a reset, disable or protocol error,
  and HALT_AT, which stops every tile after the same command (`rp_link`, section Partitioned sets of
  `doc/interface.rst`);
- AXI4-Lite registers, interrupts, performance counters and a C register header (`sw/rp_regs.h`).

## Builds

Two builds share the RTL through the configuration struct `rp_cfg_t` in `rtl/rp_pkg.sv`. Each has a
full-size and a layout-size configuration; `rtl/builds/` holds one top per configuration.

| Configuration | Word | Lanes | Banks | Scratchpad | Largest N | Primes per set |
|---|---|---|---|---|---|---|
| W64 full (`rp_top_w64`) | 64 bit | 64 | 64 | 8 MiB | 2^16 | 64 |
| W32 full (`rp_top_w32`) | 32 bit | 128 | 64 | 8 MiB | 2^16 | 64 |
| W64 layout (`rp_top_w64_layout`) | 64 bit | 8 | 8 | 256 KiB | 2^12 | 16 |
| W32 layout (`rp_top_w32_layout`) | 32 bit | 8 | 4 | 256 KiB | 2^12 | 16 |

The layout-size configurations are the ones intended for place and route.

## Use

The test command of CI is `make ci`, which runs lint, the CI set of tests, the elaboration checks, the formal
proofs and the mutants in one `make -j` over every core (`nproc`), then merges and reports the coverage, and ends
with the CPU time of the steps, the ten costliest and a `N passed, N failed` line. The longest tests start first. `.ci/run` installs the Debian and Python packages it uses first. The CI set
holds every unit test and every top-level case once, one seed of each random family and a smaller set of
macro-model and random-start runs; the unit tests and the W32 layout cases run under Verilator with coverage.
The further seeds, builds and long measurements run from the targets below, and `make test-full` runs all of
them.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on every build; the two full-size Verilator runs take turns on a lock because of their memory (K16) |
| `make test` | the CI set: reference-model checks, every unit testbench and transform case, every top-level case on one layout build, the design review cases on W64 layout, the register test on both full-size builds, the first seed of the random streams and of the error streams, the RAM macro models on rp_bconv and rp_dma under coverage and on two top-level cases, the W32 layout cases and the queue tests under Verilator with coverage, the CI share of the file-driven exactness count on one set, the review cases of the two lane queues on W64 layout, and five random-start cases on the coverage model with seed 3; a case runs once, and its other builds, simulator and RAM models are in `make test-full` |
| `make coverage`, `make coverage-report` | line and branch coverage of `rtl/` and the cover points of the test plan, from the CI share of runs under Verilator, per unit and in total against 90%; a point known to be unhit would be listed in `dv/coverage/known_misses.txt`, which holds none |
| `make coverage-w64` | the W64 layout share under coverage, outside CI |
| `make formal`, `make formal-<proof>` | the SymbiYosys proofs of `dv/formal`: FIFOs, scoreboard, retirement, 4 KiB split and window credits, each unbounded, the scratchpad arbiter over eight requesters, bounded at 48 cycles, and the receive side of the tile link, bounded at 18 cycles |
| `make model`, `make model-<model>` | the Murphi models of the tile link protocol of the partitioning plan (`dv/protocol`, `doc/partitioning.rst`) and the readings of its cases CE9 and CE10 that must fail (`make model-ce9`, `make model-ce10`), outside CI; needs the Debian package rumur |
| `make test-link`, `make test-link-all` | the tile link unit in rings of two to four units with a scratchpad model, against a reference model: every case on W64 layout, W32 layout and W64 full (CI), and the other ring sizes |
| `make test-part-<build>`, `make test-part-<build>-<case>_t<T>` | partitioned sets on rings of two to four whole tiles (`dv/tb/rp_tb_tiles.sv`, `dv/tests/test_part.py`), each result against the one-tile model and big integers; `make test-part-ci` is the CI share |
| `make test-full` | `make test` and every other test target: each top-level case on both layout builds, the remaining macro-model, Verilator and random-start runs, the other seeds, the full-size busy-slot and DMA-rate runs, and every transform unit case on both full-size builds (`make test-ntt-full`) |
| `make test-seeds` | the seeds and builds of the random streams, error streams and random-start runs that CI leaves out |
| `make test-macros` | every unit test and four top-level cases with the RAM wrappers mapped to the macro models |
| `make test-vtop`, `make test-vtop-<build>` | every top-level test under Verilator on the layout-size builds, from one compiled model per build |
| `make test-rand`, `make test-vrand` | five reset-sensitive top-level tests from a random initial state, on the simulator and under Verilator |
| `make test-queue-<build>-<test>` | directed cases that fill the queues and stall every port (`dv/tests/test_queues.py`) |
| `make test-review-<build>-<test>` | the cases of the design review of this release (`dv/tests/test_review.py`) |
| `make perf` | the full-size measurements: busy slots at N = 2^10 to 2^16 and the DMA rate on both full-size builds, and the transform engine alone (`make perf-ntt-0`, `make perf-ntt-1`) |
| `make test-scale-<build>` | the modup, moddown, rescale, tqscale and OVERLAP tests on a layout-size build |
| `make test-ksw-<build>`, `make test-auto-<build>` | the key-switching and automorphism tests of a layout-size build, against the model and by toy-RLWE decryption |
| `make test-behz-<build>`, `make test-behz-bfv-<build>`, `make test-behz-err-<build>` | the cases of the integer-only path on a layout-size build: both int forms against the model and the bounds of the specification (`dv/tests/test_behz.py`), a toy BFV multiplication and a chain of them against the HPS path, mixing with ksw and HPS commands (`test_behz_bfv.py`), and table, ECC, reset and halt errors (`test_behz_errors.py`); CI runs them on W64 layout but the chain |
| `make test-behz-bfv-mutant` | the BFV chain on a copy of the RTL with a deliberate test bug (r of the lift taken in [0, 2^e)), which passes only when the noise check fails on the copy |
| `make perf-behz-w64`, `make perf-behz-w32` | the cycle targets of modup int and tqscale int at N = 2^12 on a full-size build |
| `make test-hoist-<build>`, `make perf-hoist-w64` | the hoisted-rotation cases of `dv/tests/test_hoist.py` on a layout-size build, and the hoist and hrot target run on W64 full |
| `make test-klss-<build>`, `make perf-klss-w64` | the cases of decomposed keys of `dv/tests/test_klss.py` on a layout-size build, against the model and by toy-RLWE decryption, and the decomposed ksw at the ksw target shape beside the hybrid one on W64 full |
| `make perf-ksw-w64`, `make perf-ksw-w32` | the ksw target run at N = 2^12 on a full-size build (about 20 minutes each) |
| `make perf-ksw-shapes`, `make perf-ntt16-w64` | the ksw shapes of design review KS1 and KS2 against the target on W64 full, and ntt then intt at N = 2^16 on W64 full (`dv/tests/test_perf.py`) |
| `make test-exact` | exactness of the four scaling commands over the Table 1 parameter sets, 10^5 coefficients per set and command, with a summary table (`make test-exact-ci` runs one set per build) |
| `make test-vexact`, `make test-vexact-ci` | the same exactness runs and summary under Verilator, from one compiled model per exactness configuration |
| `make test-exact-full`, `make test-exact-path-<build>-<set>` | the exactness count on the conversion path (rp_scale, rp_bconv and the lane step of `dv/unit/exact`), 10^5 coefficients per set and command, smallest set first, with a summary table |
| `make test-exact-count`, `make test-exact-count-<build>-<set>` | the exactness count of record: Python writes the tables, programs and source polynomials of each set to files, a SystemVerilog testbench around the conversion path runs them as a compiled Verilator program with no Python in the loop, and Python checks every output against CRT reconstruction and round() in big integers; one target per set, a summary table at the end (`make test-exact-count-ci` is the CI share on one set, `make test-exact-count-mutant` shows on a copy of the RTL with a deliberate test bug in the quotient estimate that the check reports wrong coefficients) |
| `make elab` | synthesis elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | deliberate one-line test bugs on copies of the RTL (`dv/mutants/`), one target per row (`make mutant-M01`) |
| `make synth` | synthesis of the full-size builds at the slow corner (outside CI) |
| `make synth-layout` | synthesis of the two layout-size builds as whole tops (`make synth-w64_layout`, `make synth-w32_layout`) |
| `make synth-units` | synthesis of the lanes, transform engine, twiddle factory, element-wise sequencer and dispatcher at full size, one unit at a time through `syn/wrappers` (`make synth-ntt-w64` runs one) |
| `make synth-units-all` | `make synth-units` and the scratchpad, DMA, DMA port, command, register, automorphism, key-generator, scaling and conversion units on both full-size builds, the conversion array also by its parts (`make synth-bconv-parts`: one column, `rp_bconv_ctrl` and `rp_bconv_result`) |
| `make pnr`, `make pnr-<build>`, `make pnr-<unit>-<build>` | place and route of the layout-size builds through `syn/wrappers`, from one `config.mk` per build in `syn/pnr` and `syn/rp_clock.sdc`, with the report of `syn/rp_pnr_report.py`; each build is the runs csr, cmd, dma, spad, lane_ctrl, ntt, ew, scale and auto whole, one lane slice, one conversion column, one SHAKE128 core and one rejection sampler as the repeated parts of the lanes, the conversion array and the key generator, and the logic around them as rp_lane with one lane, rp_bconv without its columns, the sequencer of rp_prng, its chunk writer with two slots in place of twelve (`prng_writer`), and rp_prng whole with one SHAKE128 core of six, its two samplers and a writer of two slots (`prng_one`), which holds its abort register, absorb block and load select (K3) |
| `make equiv`, `make equiv-<build>`, `make equiv-<unit>-<build>` | equivalence of each routed netlist with its RTL; a run without an answer after 20 minutes (`EQ_WALL`) fails, and the netlist must match every unknown value of the RTL (K38) |
| `make test-gate-<build>` | the synthesized netlist of a whole layout-size build, synthesized with its hierarchy kept (`build/synth/<build>_hier`), whose repeated modules Verilator compiles once as hierarchy blocks; the run from X needs about 18 GB, the machine to itself: `make test-gate-x-<build>` runs the register test from X in the simulator and checks that the valid and ready outputs of the three ports and the interrupt are known at every clock edge after reset; `make test-gate-vrun-<build>` loads one limb at N = 2^10, runs ntt and intt, stores both results and compares them with the model, under Verilator from a random two-state start (`make test-gate-vrun-rtl-<build>` runs the same case on the RTL); `make test-gate-run-<build>` runs `test_one_limb_ntt_intt` in the simulator at about one cycle per second; results in `doc/results.rst` and K3 |
| `make test-ntt-full`, `make test-ntt-full-<build>`, `make test-ntt-w32_layout` | every transform unit case with the lane array on W64 full and W32 full, one simulation per build (about 39 and 29 CPU-minutes), and on W32 layout (the CI cases run on W64 layout) |
| `make test-prng-one-<build>` | the rp_prng unit tests but its rate tests at one SHAKE128 core, from the testbench's own configuration (`PRNG_CORES=2` to 5 for another count), in CI on every build but W32 layout, whose coverage run holds every rp_prng test |
| `make test-gate-unit-dma-<build>`, `make test-gate-unit-cmd-<build>` | the synthesized netlists of rp_dma and rp_cmd from X in their unit testbenches: rp_dma with the traffic that begins a top-level round trip, rp_cmd beside its RTL through the expansion and conversion programs |

The tools used for each step are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, registers, commands, statuses, ordering, memory images, tables and arithmetic.
- `doc/microarchitecture.rst`: units, micro-operations, scratchpad layout, lanes and transforms.
- `doc/design_review.rst`: review findings and the test that covers each.
- `doc/partitioning.rst`: the plan of limb partitioning across tiles, its capacity direction and model checks; the
  built part is specified in `doc/interface.rst` (K52).
- `doc/verification.rst`: test plan, measured results and the known-issues list.

## Measured results

Each figure names the make target that measured it. See `doc/verification.rst` for the full list.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Busy butterfly slots, ntt then intt of one handle, 8 limbs, N = 2^12, W64 full | at least 90% | 96.0% (9a20025) | `make test-busy-w64-12` |
| Busy butterfly slots, same, N = 2^14, W64 full | at least 90% | 98.7% (9a20025) | `make test-top-w64-test_busy_slots BUSY_LOG_N=14` |
| Busy butterfly slots, same, N = 2^12 / 2^14, W32 full | at least 90% | 92.5% / 98.4% (9a20025) | `make test-top-w32-test_busy_slots BUSY_LOG_N=12,14` |
| One limb at N = 2^16, ntt then intt of one handle back to back, 8 limbs, W64 full | 8,192 cycles | 8,212.1 cycles per limb, 99.8% of butterfly slots busy (K4) | `RP_PERF_LIMBS=8 make perf-ntt16-w64` |
| Busy butterfly slots of the transform engine alone, 8 limbs, N = 2^12 / 2^14 / 2^16, W64 full | at least 90% | 96.1% / 98.7% / 99.8% | `make perf-ntt-0` |
| Top-level `ct` load rate, four loads back to back, 200 / 500 cycles of latency, W32 layout and W64 layout | one beat per cycle | 1.000 / 0.990 beats per cycle at the port, 0.999 / 0.987 by PERF_DMA_CT_BUSY (K5) | `make test-top-w32_layout-test_dma_rate`, `make test-top-w64_layout-test_dma_rate` |
| Top-level `ct` store rate, four stores back to back, 200 / 500 cycles of latency, W32 layout and W64 layout | one beat per cycle | 0.999 / 0.999 at the port, 0.998 / 0.998 by PERF_DMA_CT_BUSY | `make test-top-w32_layout-test_dma_rate`, `make test-top-w64_layout-test_dma_rate` |
| Top-level `ct` load and store rates as above, 500 cycles of latency, each image 64 m bytes past a 4 KiB boundary (m = 1, 5, 11, 15), W32 layout and W64 layout | one beat per cycle | loads 0.975 at the port and 0.968 by PERF_DMA_CT_BUSY on both builds, stores 0.999 and 0.998 on W64 layout and 0.996 and 0.994 on W32 layout, a miss (K46) | `make test-top-w32_layout-test_dma_rate_offset`, `make test-top-w64_layout-test_dma_rate_offset` |
| DMA alone, both ports, loads and stores, 200 / 500 cycles of latency | one beat per cycle | loads 1.000 / 0.987, stores 1.000 / 1.000 | `make test-dma` |
| DMA alone, `ct` loads and stores of four images 64 m bytes past a 4 KiB boundary (m = 1, 7, 15, 42), 500 cycles of latency | one beat per cycle | loads 0.981 to 0.982 against the aligned 0.982, stores 1.000, a miss (K47) | `make test-dma` |
| Start of a command on another resident set | within 64 cycles | 6 cycles | `make test-top-w64_layout-test_sets_64_cycles` |
| Conversions on two resident sets: modup then modup, retire(B) - retire(A) - d(B); modup then ntt, start(B) - start(A) | within 64 cycles | -327 cycles; 7 cycles (W64 layout) | `make test-scale-w64_layout-test_scale_sets_64_cycles` |
| A load, an ntt and an add on another set queued behind a ksw, an auto and a modup, start(B) - start(A) and cycles until B reaches its unit, both layout builds | within 64 cycles | at most 14 and 13 cycles | `make test-ksw-<build>-test_sets_behind_ksw`, `-auto`, `-modup` |
| A load, an ntt and an add on another set written to the ring 1,000 cycles after a ksw or auto issued, both layout builds | within 64 cycles of reaching the decoder | issued 7 cycles after the decoder takes each; the ntt on the lanes 4 cycles after its issue and the add 2,096 to 3,648, against 11,957 to 17,230 when their lane work queued behind the key switch's (K20) | `make test-ksw-<build>-test_sets_mid_ksw`, `-test_sets_mid_auto` |
| A ninth command, on a third set, behind a ksw and seven loads that passed it, start(B) - start(A), both layout builds | within 64 cycles | 7 (W64 layout) / 7 (W32 layout) cycles, with 16 contexts | `make test-review-<build>-test_review_eighth_behind_ksw` |
| Key-record read beside table reads and a key stream | within 64 cycles | at most 4 cycles | `make test-dma` |
| Key stream of a ksw at 500 cycles of read latency, layout builds | at least 0.98 beats per cycle, as `ct` | 0.990 (W64 layout) / 0.998 (W32 layout), with 64 load slots on the key port | `make test-review-<build>-test_review_stream_rate_500` |
| Conversion passes back to back, N = 2^12, W64 full: extension of 2 primes to 6, of 6 to 2, t/q step of 4 to 2, digit of 2 primes to 4 | 64 products per cycle | 768 / 768 / 896 / 512 cycles between passes, each equal to its term cycles | `make perf-bconv-w64` |
| ksw of an evaluation-domain source at N = 2^12, 6 Q + 2 P limbs, dnum 3, g = 3, w = 24, 200 cycles of latency, W64 full, within 1.3x its NTT-bound time | at most 19,968 cycles | 18,545 cycles | `make test-ksw-w64-test_ksw_target_w24` |
| ksw as above, evaluation-domain source, with w = 9, with w = g' = 3 (design review KS1), and with g = 1 and g = 2 below d = 3 (KS2) | at most 19,968 cycles | 18,478 / 24,566 / 23,288 / 21,004 cycles, so the last three miss (K21); the last three on the RTL of 9a20025, two cycles each above their runs before the set-up change | `make test-ksw-w64-test_ksw_target_w9`, `make perf-ksw-shapes` |
| ksw with a decomposed key (beta = 2, r' = 3 T primes of 60 bits), N = 2^12, 6 Q + 2 P limbs, dnum 3, g = 3, 200 cycles of latency, evaluation input, W64 full, w = 3 / w = 6 | no target | 61,700 / 51,188 cycles, against 18,749 for the hybrid key of the same shape with w = 6 in the same run; both halves stream over `key`, which was busy for 37,292 cycles at w = 6 (K51) | `make perf-klss-w64` |
| One hoist and four hrot (k = 5, 25, 125, 2N - 1, different keys), N = 2^12, 6 Q + 2 P limbs, dnum 3, g = 3, w = 6, 200 cycles of latency, evaluation input, W64 full, from the hoist's issue to the last retirement | at most 75,878 cycles | 63,512 cycles; four auto of the same shape 77,188 cycles (no target) | `make perf-hoist-w64` |
| One hrot alone, same shape | at most 15,974 cycles | 14,752 cycles | `make perf-hoist-w64` |
| Regenerated key half at the worst primes | at least 64 accepted bytes per cycle | 73.0 (W64 full), 68.7 (W32 full), 64.0 (W32 layout, no margin, K18); lowest of 24 stream seeds 72.0, 68.1 and 64.0 | `make test-prng-w64`, `make test-prng-w32`, `make test-prng-w32_layout` |
| Streamed key half on `key`, 200 cycles of latency, W64 full | one beat per cycle | 1.000 | `make test-dma` |
| Automorphism of one limb | a few passes over its rows | 2 x rows + about 1 cycles (1,025 at N = 2^16, W64 full) | `make perf-auto-w64` |
| Exactness of modup int and tqscale int over 10^5 coefficients per Table 1 set, the four P primes of each set taken as its auxiliary base | every output equal to the big-integer formula and within the bounds of the specification | met on all ten sets: 100,352 coefficients per set and command, none wrong and none outside a bound; c' = x_c + Q_l for 9 to 40 coefficients per set, never x_c - Q_l | `make test-exact-count` |
| Integer passes back to back in the conversion array, layout builds: lift l = 6 to k_a = 7, fast floor of 6 to 7, Shenoy-Kumaresan of 6 to 6 | at their term cycles | 7,040 / 6,272 / 6,272 cycles, each equal to its term cycles; the smallest blocks miss (K43) | `make test-bconv-<build>` |
| Toy BFV squarings over Q, P and A (N = 2^10, t = 257), noise of the BEHZ path against the HPS path at levels 1 to 4, layout builds | within one bit at every level | at most +0.26 bits (W64 layout) and +0.16 bits (W32 layout); with the deliberate uncentred lift +3.60 bits at level 1, so that check fails | `make test-behz-bfv-<build>-test_bfv_chain`, `make test-behz-bfv-mutant` |
| modup int of c = 2 and tqscale int of c = 3, N = 2^12, 6 Q, 2 P and 7 A primes, coefficient input, 200 cycles of latency, W64 full, from issue to retirement | at most 9,152 and 24,461 cycles | 7,621 and 20,088 cycles | `make perf-behz-w64` |
| The same on W32 full | at most 4,576 and 12,231 cycles | 4,098 and 10,668 cycles | `make perf-behz-w32` |
| tqscale int on set 2 written during a ksw on set 1 | start within 64 cycles | 7 cycles, its table read while the key stream runs | `make test-behz-bfv-<build>-test_mix_tqscale_during_ksw` |
| Exactness over 10^5 coefficients per Table 1 set and command, full prime lists, on the conversion path (rp_scale, rp_bconv, the lane controller, rp_ew and 8 lanes) | exact outside the guard band, off by at most one inside it | met on all ten sets: 100,352 coefficients per set and command, none wrong outside the band, 3 to 5 of 12 to 22 inside it off by one; 45.1 million cycles at 5,890 to 29,060 cycles per second; composite rescale with d = 2 and d = l - 1 on the four W64 sets from 2^13 to 2^16 (the 2^12 set has two Q primes), 100,352 coefficients each, none wrong, 23.3 million cycles | `make test-exact-count`, `make test-exact-count-<build>-<set>` |

| Formal proofs | every proof passes | 7 unbounded proofs pass, and the cover run of the credits proof reaches its points; the scratchpad arbiter over eight requesters passes bounded at 48 cycles (`make formal-spad_arb`), and the link receive proof bounded at 18 cycles, whose cover run reaches its points (`make formal-link`, `make formal-link_cover`) | `make formal` |
| Line and branch coverage of `rtl/`, CI share | 90% per unit and in total | 98.1% / 98.5% in total, every unit at 92.6% of lines or more (rp_link 100% / 99.0% from its two coverage rings, rp_cmd 97.5% / 98.0%), the cover points hit or waived by construction but the two queues of K56, listed as known misses, from the `.ci/run` of f348b04 | `make coverage` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 138 rows, killed in the CI run of f348b04 but the seven listed in `dv/mutants/waived.txt` (five proved equivalent, two waived); the rows of the later work's changed lines (hoisted rotations, the integer path, the basis and DMA lines, composite rescale, decomposed keys, and M135 to M146 on the link unit and the partitioned-set lines) were drawn with `draw_mutants.py --since`, and M13, M68, M72 and M77 left the table with their lines | `make mutants` |
| CI time, `.ci/run` from a fresh clone with an empty home folder, alone on 8 cores | about half an hour on 8 cores; at most 100 minutes of CPU time and 20 minutes with the integer-path cases | 36 minutes 13 seconds and 271.2 minutes of CPU time (263.1 user, 8.1 system) on f348b04, 1,471 passed, 0 failed, alone on the machine (K26: none of the three is met) | `.ci/run` |
| Place and route of the layout-size builds, unit by unit and by repeated parts, WC and BC at 360 MHz, port budgets that add up across each connection (section Layout results of `doc/results.rst`) | every net routed, no DRC, no negative slack | 38 of 38 runs pass; 36 are proved equal to their RTL with unknown values required to match, and the equivalence of the two runs of the link unit is undecided (K55) | `make pnr`, `make equiv` |

The transform engine's own figures use the behavioural lane model of its unit testbench; the top-level figures
use every unit. Synthesis of the full-size builds is unit by unit (`make synth-units-all`), because a whole full-size top
did not fit the memory of the shared machine (K31). The known issues, with reasons, are listed in
`doc/verification.rst`.

The layout runs are given in the following table, each with the commit of the RTL it ran on, its result against the
criteria of the place-and-route row above and its equivalence check (`make pnr-<unit>-<build>`, `make equiv-<unit>-<build>`).
Their figures are given in section Layout results of `doc/results.rst`.

| Run | W64 layout | W32 layout |
|---|---|---|
| `csr` | `b9b8c14`, pass, equal | `b9b8c14`, pass, equal |
| `cmd` | `641f33d`, pass, equal | `641f33d`, pass, equal |
| `dma` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `spad` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `lane_ctrl` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `ntt` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `ew` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `lane_slice` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `lane_one` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `scale` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `bconv_col` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `bconv_ctrl` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `auto` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `prng_core` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `prng_sampler` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `prng_seq` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `prng_writer` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `prng_one` | `79c0019`, pass, equal | `79c0019`, pass, equal |
| `link` | `641f33d`, pass, equivalence undecided (K55) | `b9b8c14`, pass, equivalence undecided (K55) |
