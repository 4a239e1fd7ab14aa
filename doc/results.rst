.. measured results, included by verification.rst

The measured figures are given in the following table, each with the make target that measured it.

================================================ ============== ========================== ==============================================
Figure                                           Target         Result                     Make target
================================================ ============== ========================== ==============================================
Busy butterfly slots, ntt then intt, 8 limbs,    at least 0.90  0.887 (missed, K1)         ``make test-top-w64-test_busy_slots
N = 2^12, W64 full                                                                         BUSY_LOG_N=12``
Busy butterfly slots, N = 2^14, W64 full         at least 0.90  0.936                      ``make perf``
Busy butterfly slots, N = 2^10, W64 full         reported       0.534                      ``make perf``
Busy butterfly slots, N = 2^16, W64 full         reported       not measured (K4)          ``make perf``
Busy butterfly slots, layout builds,             reported       W64: 0.872, 0.906, 0.927   ``make test-top-w64_layout-test_busy_slots``,
N = 2^10, 2^11, 2^12                                            W32: 0.919, 0.944, 0.956   ``make test-top-w32_layout-test_busy_slots``
PERF_BFLY against the transforms' butterfly      equal          equal in every run         same targets
cycles
DMA load rate, 200 and 500 cycles of latency     one beat per   1.000 and 0.984 (loads),   ``make test-dma``
                                                 cycle          1.000 and 0.982 (stores)
Top-level load rate, 200 and 500 cycles          reported       about 0.90 and 0.79 (K5)   ``make test-top-w64_layout-test_dma_rate``
Start of a command on another resident set,      within 64      6 cycles                   ``make test-top-w64_layout-test_sets_64_cycles``
different units                                  cycles
Gap on a shared unit, retire(B) - retire(A) -    at most 64     below 0                    ``make test-top-w64_layout-test_sets_64_cycles``
d(B)
Descriptor to issue, scoreboard clear            under 16       7 cycles                   ``make test-cmd``
Element-wise add over 128 rows (W64 layout)      scratchpad     412 cycles for 384         ``make test-ew``
                                                 bound          scratchpad accesses
ksw at N = 2^12, 6 Q, 2 P, dnum 3                1.3 x NTT      not built (K2)             --
                                                 bound
Exactness over 10^5 coefficients per set         exact outside  not built (K2)             --
                                                 the guard band
================================================ ============== ========================== ==============================================

Synthesis was run per unit at the ASAP7 slow corner against the 2,778 ps clock with ``syn/rp_clock.sdc``;
the whole design was not synthesized for this release. The unit results are given in the following table.

=============================================== ================ =====================================================
Module                                          Worst slack      Note
=============================================== ================ =====================================================
rp_lane_slice, W64                              +355 ps          one lane, about 5,580 flops
rp_lane_slice, W32                              +375 ps
rp_lane at W64 layout                           +157 ps          constant RAM as macros
rp_ew and rp_lane_ctrl at W64 layout            +183 ps
rp_csr, W64 full                                +26 ps
rp_cmd sub-modules, W64 full                    +45 to +463 ps   rp_cmd_handles -65 ps on an input driven by a flop (K8)
rp_ecc_dec                                      +83 ps
rp_spad at W64 layout                           +24 ps estimate  netlist timing -3,975 ps on unbuffered macro pins (K8)
rp_dma_port at W64 layout                       +36 ps estimate  netlist timing fails on unbuffered macro pins (K8)
=============================================== ================ =====================================================
