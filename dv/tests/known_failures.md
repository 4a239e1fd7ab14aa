# Known failures of the top-level tests

Each case below is a design behaviour that differs from doc/interface.rst. The tests that show it stay in the
suite and fail until the design is corrected.

## 1. Scratchpad assertion `req_stable` fails

Configurations: W64 full (`test_arithmetic`), W32 full (`test_registers`, `test_tensor_with_selects`,
`test_invalid_reasons` run together, three failures at 15,296 ns, 16,407 ns and 16,451 ns), W64 layout
(`test_arithmetic` of the full run, 13 failures from 198,358 ns). The command results still match the model.

In W64 full the concurrent assertion at rtl/rp_spad.sv line 271 fails twice, at 16,654 ns and 16,699 ns of simulated time
(the test starts at 2,089 ns, so in the first batch of commands, with loads, element-wise commands and transforms
in flight). A requester changed its request while waiting for a grant. The simulator then exits with a non-zero status, so the run
reports one extra failure.

## 3. Butterfly busy-slot ratio below 0.90 at N = 2^12 in W64 full

Configuration: W64 full. Test: `test_busy_slots` (run with RP_BUSY_LOG_N=10,12,14).

```
basis 0 (N = 2^12, 8 Q primes)
load h1 <image> set=0 level=8 row=0
PERF_CTRL.CLEAR
ntt h1
intt h1
```

PERF_BFLY is 6,144, exactly the butterfly cycles the two transforms need, but the ntt start to intt retire
time is 6,927 cycles, a ratio of 0.887 (0.879 against PERF_CYCLES). The target is at least 0.90. At
N = 2^10 the ratio is 0.534 (reported only).
