# Goby-FHE

Goby-FHE is a CKKS key-switching engine for an encrypted-ML training
accelerator. It takes one polynomial in NTT form over a job's l+1 limbs, runs
ModUp, the key inner product and a ModDown fused with rescale in one streaming
datapath, and adds the result into the job's (c0, c1). Ring degrees run from
2^12 to 2^16 with up to 48 ciphertext and 12 special 36-bit primes, and the
digit count (dnum) is chosen per job. The RTL is Verilog-2005 with bound
SystemVerilog checkers, written for ASAP7 at 360 MHz.

## Block diagram

```
       AXI4-Lite  irq
           |       ^
    +------v-------+------+    jobs     +----------+
    |       gb_cmd        |------------>|  gb_seq  |------ limb commands -------+
    | CSRs, four queues,  |<------------| two job  |                            |
    | status ring         |   records   | contexts |                            |
    +---+-------------+---+             +----+-----+                            |
        | loads       | descriptors          | references, constants            |
        |             | and records     +----v-----+                            |
        +-------------|---------------->| gb_param |                            |
                      |                 | 8 slots  |                            |
                      |                 +----+-----+                            |
                      |                      | image                            |
                  +---v----------------------v--+                               |
   m_ct   <=====> |                             |   +--------+--------+--------+v--------+--------+
   m_key0 <=====> |           gb_dma            |   | gb_ntt |gb_bconv| gb_kmac|gb_mdown| gb_kexp|
   m_key1 <=====> |                             |   | xpose, |  256   |   64   |   64   |   24   |
                  +--------------+--------------+   | twid   |  MACs  |  lanes |  lanes |  lanes |
                                 |                  +---+----+---+----+---+----+---+----+---+----+
                                 |                      |        |        |        |        |
                  +--------------v----------------------v--------v--------v--------v--------v----+
                  |  gb_spad: 96 banks of 32 coefficients in 12 groups, 13 line requesters,        |
                  |  fixed priority with aging                                                     |
                  +--------------------------------------------------------------------------------+
```

All polynomial data between units passes through the scratchpad as lines of
256 coefficients. gb_seq is the only unit that decides what runs; it issues
limb-sized commands to each unit and tracks their completions.

## Features

What the repository holds and what its tests show:

- The KS build (`rtl/gb_ks.f`, top `gb_top`): relinearization and key
  switching with and without fused rescale, bit-exact to the C++ reference
  model at N = 2^12 in the top-level tests.
- Four job queues with doorbells, pause, drain and abort, a status ring with
  a phase bit, a level interrupt and performance counters (gb_cmd).
- Eight double-buffered parameter slots with CRC-32 and legality checks,
  generation tags and reference counts (gb_param).
- A 128-butterfly NTT engine with an on-the-fly twiddle generator and a
  four-block transpose buffer, NTT and INTT from 2^12 to 2^16 (gb_ntt,
  gb_twid, gb_xpose).
- Basis conversion with 80-bit lazy accumulation over up to 13 sources, the
  key inner product, and ModDown with the fused rescale (gb_bconv, gb_kmac,
  gb_mdown).
- On-chip key-a expansion with 24 SHAKE128 lanes (gb_kexp).
- Three AXI4 512-bit masters with 32 outstanding 16-beat bursts per port
  (gb_dma), and the 64 MiB scratchpad with its aging arbiter (gb_spad).
- The NTT-domain automorphism unit for hoisted rotations (gb_auto), tested on
  its own. The KSR build that uses it is not yet assembled; see the known
  issues.

## Using the repository

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on the KS build |
| `make test` | every unit test, the model's self-checks and the top-level quick suite |
| `make elab` | Yosys elaboration of every unit and of the KS build; fails on a latch, a logic loop, or an undriven or multiply driven net |
| `make mutants` | the drawn one-line faults of every unit whose tests pass, each against its unit test |
| `make formal` | the SymbiYosys proofs (gb_param, gb_cmd, gb_spad) |
| `make test-top-long` | the top-level sweeps (use case 1 at N = 2^12, 500-cycle memory latency, one-limb rings) |
| `make test-model-long`, `make test-ntt-long`, `make test-auto-long`, `make test-bconv-long` | longer unit and model sweeps |
| `make syn-modmul` | synthesis and slow-corner timing of gb_modmul and one butterfly |
| `make synth-UNIT`, `make synth` | synthesis and slow-corner timing of one unit, or of the full-size gb_top |
| `make pnr-UNIT`, `make pnr` | the stock OpenROAD flow on ASAP7 through routing and sign-off checks at both corners |

`make pnr` runs unit by unit, with the 4 MiB scratchpad configuration
(`SPAD_ROWS` = 304), from one flow configuration and one SDC in `syn/`,
because the whole block is far above 40,000 cells. The flow is described in
the Implementation chapter of the user guide.

`bash .ci/run` is the CI entry point. It checks that the tools it needs are on
the path (Verilator 5.05x, slang, Yosys with `read_slang`, Verible), installs
the distribution packages it calls, and runs `make lint`, `make elab`,
`make mutants` and `make test`. The tests need only Python's standard library.

The documentation is in `doc/`: the interface specification
(`doc/interface.rst`, everything seen at the ports and registers), the
arithmetic, the microarchitecture and one chapter per unit. The software
register header is `sw/gb_regs.h`.

## Measured results

Every figure below was measured in this repository by the make target named
beside it. Targets are the requirements' figures; where a figure is not yet
measured at the top level, the table says so.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| KS job, N = 2^12, l = 3, K = 2, dnum = 2, with / without rescale | 11,238 / 11,559 cycles, bit-exact | | `test-top` |
| use case 1 at N = 2^12: every legal level 1..24 and dnum in {1,2,3,4,6} | 106 legal pairs bit-exact, the 14 with alpha > K rejected | all legal pairs bit-exact | `test-top-long` |
| use case 1 at N = 2^12 and 2^13, reference model: CRT error of c0' + c1'*s | 90 to 200 against a bound of 780 (plain) and 845 (fused) at K = 12 | within the stated bound | `test-model-long` |
| NTT butterfly utilization, back-to-back limbs, N = 2^12 / 2^13 | 100.0 % / 95.4 % | at least 95 % | `test-ntt` |
| NTT cycles per limb, back-to-back, N = 2^12 / 2^13 | 192 / 436 | (N/2)*n/128: 192 / 416 | `test-ntt` |
| gb_modmul and one butterfly, worst setup slack at the slow corner, 2,778 ps clock | +900 ps and +1,065 ps | no negative slack | `syn-modmul` |
| unit synthesis, worst setup slack at the slow corner after pre-placement buffering: gb_modmul, gb_cmd, gb_param, gb_dma, gb_auto | +446, +369, +451, +728, +901 ps | no negative slack | `synth-modmul`, `synth-cmd`, `synth-param`, `synth-dma`, `synth-auto` |
| gb_seq synthesis, same conditions | −210 ps on the key-limb address sum (target missed) | no negative slack | `synth-seq` |
| gb_modmul layout: routed, router DRC, setup and hold slack at the slow / fast corner | 0 DRC, setup +536 / +1,313 ps, hold +89 / +35 ps | no violation, no negative slack | `pnr-modmul` |
| DMA read rate per port at 500 cycles of latency, random backpressure | 0.978 to 0.981 beats per cycle | at least 0.95 | `test-dma` |
| DMA write rate at 500 cycles of latency | 0.978 beats per cycle | | `test-dma` |
| key expansion rate, 24 lanes busy | 167.96 bytes per cycle | 168 | `test-kexp` |
| scratchpad grant bound | 27 cycles, reached in a directed case | the stated bound | `test-spad`, `formal-spad` |
| basis conversion, one target limb | N*max(S,4)/256 cycles exactly | N*max(S,4)/256 | `test-bconv` |
| key inner product / ModDown combine, cycles per line | 5.00 / 5.00 (4.00 without c) | | `test-kmac`, `test-mdown` |
| automorphism, cycles per line back to back | 1.007 to 1.015 | | `test-auto` |
| parameter load, N = 2^12 with 5 primes / full N = 2^16 image | 978 / 6,997 cycles | | `test-param` |
| use case 2, back-to-back KS at N = 2^13, l = 23, dnum = 3, K = 8, 300-cycle memory | 82,630 cycles per job, NTT utilization 75.7 %, 10 of 10 bit-exact (targets missed) | at most 80,000 cycles, at least 85 % | `test-top-perf` |
| use case 2 with functional unit models timed at the architecture's rates (not the RTL datapath) | 68,153 cycles per job, NTT busy 99.6 % | at most 80,000 cycles, at least 85 % | `test-seq-perf` |
| use case 3, random commits under traffic on four queues | 200 jobs, each bit-exact under its own generation; no commit lost; illegal images rejected | | `test-top-uc3` |
| use case 3, extra idle datapath cycles from a slot change between back-to-back jobs | at most 593, the largest idle count of a slot-changing pair less the smallest of a same-slot pair | at most 1,500 | `test-top-uc3` |

The proofs that were run:

| proof | result | make target |
| --- | --- | --- |
| gb_param_ctrl: no mixed generation, no reference-count underflow, no lost commit | unbounded pass (abc pdr), 2 queues, 2 slots | `formal-param` |
| gb_cmd: per-queue record order, nothing lost or duplicated | unbounded pass (k-induction at depth 4), four queues | `formal-cmd` |
| gb_spad: every grant within the bound, one grant per group | unbounded pass at 5 and 7 requesters; at the full 13 requesters a bounded proof to depth 36 and a cover of the 27-cycle wait | `formal-spad`, `formal-spad-bmc` |

Besides CI, these longer targets were run once while this revision was
built, some before the last changes to the units they cover: parts of
`test-top-long` (the use-case-1 sweep, and top_ks, top_fence and top_abort on
the one-limb-ring build; its KSR part cannot build), `test-model-long`,
`test-ntt-long`, `test-auto-long`, `test-bconv-long`, `test-seq-perf`,
`test-dma-seeds`, `formal-spad-bmc`, `syn-modmul`, `test-top-perf`,
`test-top-uc3`, the `synth-UNIT` targets in the table and `pnr-modmul`.
`make synth` and the full `make pnr` have not been run.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a failing
check. Failing tests and unkilled mutants are also listed in
`dv/known_failures.txt`, which the test and mutant runners read so that they
report these without failing CI.

- The KSR build is not assembled. gb_auto is built and tested on its own, but
  `rtl/gb_ksr.f` does not exist, gb_top does not instantiate gb_auto, and
  gb_seq answers every ROT job with UNSUPPORTED in both builds. The top-level
  test top_rot is therefore not run, nor are the BAD_ROTS and OVERLAP checks
  in RTL, hoisted rotations or use case 6.
- Use case 2 misses both targets at the top level after two attempts: the
  best figures are 82,630 cycles per back-to-back key switch against 80,000,
  and 75.7 % NTT utilization against 85 % (`test-top-perf`, top_uc2_perf, a
  known failure). Outputs are bit-exact. The datapath is idle 5.3 % of the
  time, so most of the loss is inside gb_ntt, whose four-step pipeline does
  not stay full with only one or two transforms queued.
- Use case 4 is covered by top_abort (one queue aborted mid-job, the other
  queue's job exact), and use case 5 by top_mem_error (SLVERR on a key fetch).
  A DECERR and a ciphertext-port error mid-job are covered only in the unit
  tests of gb_seq and gb_dma.
- No top-level run at N = 2^13 to 2^16 has been made; those sizes are covered
  by the unit tests (gb_ntt, gb_auto, gb_bconv, gb_kexp, gb_dma) and by
  test-seq-perf with functional unit models (the largest KS job, N = 2^16,
  48 limbs, K = 12).
- Mutants: M18 (gb_mdown) and M27 (gb_spad) survive and are equivalent by
  argument only; M30 (gb_keccak_round) makes the simulator stop on a
  combinational loop, which is not a kill. Both waivers are used, for M07
  (gb_cmd) and M16 (gb_kmac), also by argument; an eqy run on M07 did not
  close its induction.
- The gb_spad grant-bound proof is unbounded only at 5 and 7 requesters; at
  the full 13 it is bounded (depth 36).
- Key expansion runs at 167.96 bytes per cycle, 99.98 % of 168, because a lane
  loses a round when two lanes finish in the same cycle. Its test accepts
  this with a stated tolerance.
- NTT utilization at N = 2^13 is 95.4 % with an 85 % scratchpad grant rate in
  the unit test, and 94.2 % at a 70 % grant rate.
- Legality checks do not test primality, so a composite q that passes the
  table and root checks is accepted.
- gb_seq misses timing by 210 ps at the slow corner on its key-limb address
  sum (`synth-seq`, measured before its latest change).
- Synthesis has not been run for gb_ntt, gb_xpose, gb_twid, gb_bconv,
  gb_kmac, gb_mdown, gb_spad and gb_kexp (gb_kexp's was stopped after 25
  minutes in technology mapping), nor for the full-size gb_top
  (`make synth`). Layout has been run only for gb_modmul; `make pnr` over
  every unit and the gate-level check of a synthesized netlist in Icarus have
  not been run.
- The line buffers of gb_dma and gb_auto are slices of 2,048 bits, below the
  macro threshold, so they synthesize to about 200,000 and 100,000 flops.
- The coverage target and the use-case-6 measurement do not exist yet.
- CI takes longer than its ten-minute aim: the top-level build alone takes
  about 4 minutes on two cores, and the elaboration of the whole KS build
  about 20 minutes.
- gb_ntt.v holds about 630 lines of logic, slightly over the 600-line split
  guideline.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | `include/gb_defs.vh`, `common/` (multiplier, FIFO, RAM wrappers), `units/`, `sva/` (bound checkers), `gb_top.v`, file lists |
| `dv/` | `model/` (C++ reference model), `py/` (generator and CRT checks), `top/` (top-level harness), `unit/` (unit testbenches), `formal/`, `mutants/`, `scripts/`, `tests/cases/` |
| `doc/` | user guide in reStructuredText |
| `syn/` | synthesis and layout configuration for the OpenROAD flow |
| `sw/` | C register header |
