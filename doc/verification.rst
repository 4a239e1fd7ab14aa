======================
Verification
======================

.. sectnum::

Approach
========

The block has one transaction-level reference model (``dv/model/rp_model.py``), written from the interface
specification without reading the RTL. Expected values come from the model or from independent Python
big-integer arithmetic: a schoolbook negacyclic product for the transforms, big-integer residues for the lanes,
and a Python layout model for the DMA and the scratchpad. The model itself is checked without a simulator by
``make test-model``.

The top-level tests drive ``rp_top`` through ``dv/tb/rp_tb_top.sv`` with cocotb and cocotbext-axi: an AXI4-Lite
manager on ``csr`` and two AXI4 memories on ``ct`` and ``key`` with configurable latency, backpressure and error
responses. The hardest units have their own testbenches. Every test has a cycle watchdog, runs on a fixed seed,
and runs with the concurrent assertions on. A failed assertion fails the run.

Test plan
=========

The unit testbenches are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - What is checked
   * - rp_lane
     - ``test-lane``
     - every operation against big integers, primes of 20 to 60 bits (20 to 31 in W32), operands 0, 1, q - 1 and near q/2, latency, back-to-back set and prime changes
   * - rp_ew
     - ``test-ew``
     - add, sub, mul, mac and the fused step over whole limbs, aliasing, grant stalls, skip, uncorrectable reads
   * - rp_ntt
     - ``test-ntt``
     - transforms against the specification's loops and a schoolbook product, INTT(NTT(x)) = x at every N, N changes, skip, errors, back-to-back transforms reading rows the previous ones write
   * - rp_spad
     - ``test-spad``
     - layout conflict-freedom for every N and build, SECDED code, random traffic with a full scoreboard, arbitration and starvation bound, injection, reset under traffic
   * - rp_dma
     - ``test-dma``
     - limb round trips against the layout model, 4 KiB splitting, rate, read and write errors, uncorrectable store data, client channels, reset under traffic with the ports low in reset
   * - rp_cmd
     - ``test-cmd``
     - expansion of every command, every hazard kind, contexts, retirement, records, statuses, poison, invalid reasons, fetch error, halt and idle, forced waits, transforms issued behind conflicting transforms and the poison of a failed writer
   * - rp_csr
     - ``test-csr``
     - registers, strobes, interrupts, counters, basis sequencing, header against the specification and the RTL

The top-level tests are listed in the following table. Each runs on both layout-size configurations as
``make test-top-<build>-<test>``; the tests marked "full" also run on the full-size builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_registers``
     - reset values, ID, BUILD, GEOMETRY (also full size)
   * - ``test_basis_all_sets``
     - basis on all 8 sets, SET_VALID and SET_INFO
   * - ``test_load_store_roundtrip``
     - load and store at every N that fits (also full size)
   * - ``test_arithmetic``
     - ntt, intt, add, sub, mul, mac against the model (also full size)
   * - ``test_tensor_with_selects``
     - a tensor product formed with polynomial selects
   * - ``test_n_changes``
     - N changing between adjacent commands
   * - ``test_ring_wrap``
     - CMD_SIZE = 4 with more than 16 commands
   * - ``test_ring_size_and_high_addresses``
     - ring sizes and 64-bit addresses
   * - ``test_handle_high_bits``
     - handle fields with bits 7:6 set
   * - ``test_fence``
     - fence ordering
   * - ``test_invalid_reasons``
     - every invalid reason and its poison
   * - ``test_unbuilt_commands``
     - UNSUPPORTED and INVALID statuses of the commands of later releases
   * - ``test_poison``
     - poison per polynomial (design review R7)
   * - ``test_load_error_concurrent``
     - SLVERR in a load while a load of another handle completes
   * - ``test_store_error``
     - write-response error of a store
   * - ``test_interrupts``
     - threshold, error and drained sources
   * - ``test_memory_and_row_reuse``
     - store then load of one memory range, row reuse by a new handle (S1, S2)
   * - ``test_sets_64_cycles``
     - commands on different resident sets, 64-cycle rule
   * - ``test_fetch_error_resume``
     - descriptor read error, stop and resume (S4)
   * - ``test_reset_mid_traffic``
     - reset of block and memories in mid-traffic, access in the first cycle
   * - ``test_halt_drain_reset``
     - halt, wait for IDLE, reset, access in the first cycle (R5, S6)
   * - ``test_random_stream_seed1..3``
     - random command streams against the model, with backpressure and latency
   * - ``test_busy_slots``
     - busy butterfly slots of NTT then INTT over 8 limbs (also full size)
   * - ``test_dma_rate``
     - sustained load and store rate with 200 and 500 cycles of latency (also full size)
   * - ``test_ecc_inject``
     - single and double scratchpad errors through the registers
   * - ``test_one_limb_ntt_intt``
     - ntt then intt of one-limb handles back to back at every N, the intt starting before the ntt retires
   * - ``test_ntt_then_add``, ``test_add_then_ntt``
     - element-wise commands reading an ntt's result and ntts reading an element-wise result wait for it
   * - ``test_failed_ntt_poisons_intt``
     - an intt issued behind an ntt that fails on an uncorrectable word retires POISONED

Cover points
============

The cover points of the plan are listed in the following table. Coverage is not yet collected by a make
target (section `Known issues`_), so this table states which test exercises each point, not a measured count.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Exercised by
   * - every opcode, valid and invalid
     - ``test_invalid_reasons``, ``test_unbuilt_commands``
   * - every status code
     - ``test_poison``, ``test_load_error_concurrent``, ``test_ecc_inject``, ``test_invalid_reasons``
   * - every N from 2^10 to the build's largest
     - ``test_load_store_roundtrip``, ``test-ntt``
   * - N change between adjacent commands
     - ``test_n_changes``
   * - 8 contexts in flight, scoreboard full
     - ``test-cmd``
   * - each hazard kind (handle, rows, memory, set, fence)
     - ``test-cmd``, ``test_memory_and_row_reuse``
   * - ring wrap-around
     - ``test_ring_wrap``
   * - 4 KiB burst split
     - ``test-dma``
   * - SLVERR and DECERR on read, error on write response
     - ``test-dma``, ``test_load_error_concurrent``
   * - single and double scratchpad errors
     - ``test-spad``, ``test_ecc_inject``
   * - reset in mid-traffic, halt-drain-reset
     - ``test_reset_mid_traffic``, ``test_halt_drain_reset``

Mutants
=======

``dv/mutants/mutants.csv`` holds 30 deliberate one-line test bugs drawn across the units, 17 in control logic
and 13 in data paths, each with the make target of the test that must catch it. ``make mutants`` applies each
to a copy of the RTL and runs that test (``dv/mutants/README.rst``). Survivors found so far were answered with
new tests (DMA ports held low in reset, an injection armed across reset, a whole-table broadcast to the lanes),
except M07, which was proved equivalent to the original and is listed in ``dv/mutants/waived.txt``.

Results
=======

The figures below were measured by the named make targets on the release's RTL.

.. include:: results.rst

Known issues
============

Each line gives an issue and its reason. Failing tests listed here stay in the suite and are named in
``dv/known_failures.txt``, which keeps them from failing CI.

.. include:: known_issues.rst
