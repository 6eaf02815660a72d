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

- Two builds from one top, `gb_top`: KS (`rtl/gb_ks.f`), relinearization and
  key switching with and without fused rescale, and KSR (`rtl/gb_ksr.f`),
  which adds gb_auto and hoisted rotation jobs. Both are bit-exact to the C++
  reference model in the top-level tests. A rotation job keeps its extended
  digits across rotations and overlaps consecutive rotations on two
  accumulator pairs when the scratchpad has room, and otherwise repeats the
  ModUp for every rotation on one pair.
- Four job queues with doorbells, pause, drain and abort, a status ring with
  a phase bit, a level interrupt and performance counters (gb_cmd). An abort
  also cancels its queue's parameter load if that load has not committed.
- Eight double-buffered parameter slots with CRC-32 and legality checks,
  generation tags and reference counts (gb_param).
- A 128-butterfly NTT engine with an on-the-fly twiddle generator and a
  four-block transpose buffer, NTT and INTT from 2^12 to 2^16 (gb_ntt,
  gb_twid, gb_xpose). An N = 2^13 limb stays resident in two block buffers
  through all of its stages.
- Basis conversion with 80-bit lazy accumulation over up to 13 sources, the
  key inner product, and ModDown with the fused rescale (gb_bconv, gb_kmac,
  gb_mdown).
- On-chip key-a expansion with 24 SHAKE128 lanes (gb_kexp).
- Three AXI4 512-bit masters with 32 outstanding 16-beat bursts per port and
  line buffers in register-file macros (gb_dma), and the 64 MiB scratchpad
  with its aging arbiter (gb_spad).

## Using the repository

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on every build in `BUILDS` (default `ks ksr`) |
| `make test` | every unit test, the model's self-checks, the quick top-level suite on every build (`test-top-ks`, `test-top-ksr`) and a short random soak on both builds (`test-top-rand`) |
| `make elab` | Yosys elaboration of every build with `SPAD_ROWS` = 304, in parallel, and of any module no build reads; fails on a latch, a logic loop, or an undriven or multiply driven net |
| `make mutants` | the drawn one-line faults of every unit whose tests pass, each against its unit test and stopped at its first failing check |
| `make coverage` | line and branch coverage per unit of the unit tests and the quick top-level suite, against 90 % (not in CI) |
| `make formal` | the SymbiYosys proofs (gb_param, gb_cmd, gb_spad) |
| `make test-top-long` | the use-case-1 sweep at N = 2^12, 500-cycle memory latency and one-limb rings |
| `make test-top-uc1-13` | use case 1 at N = 2^13 on the full scratchpad (`UC_SHARD`, `UC_SHARDS` split it) |
| `make test-top-rings`, `make test-top-corners` | key switches at N = 2^14 to 2^16 with the largest KS job, and the requirements' corner cases |
| `make test-top-uc45`, `make test-top-commit-race` | use cases 4 and 5 alone, and launches swept across a commit with the checker's cover point counted |
| `make test-top-perf`, `make test-top-uc3`, `make test-top-uc6` | use cases 2, 3 and 6 with their figures |
| `make test-top-rand-long`, `make test-top-long-rules` | the random soak over 24 seeds of 100 descriptors, and the launch-limit, rotation-range and status-ring rules |
| `make test-top-rot-long` | the largest rotation jobs, a job that repeats its ModUp, and rotations with one-limb rings |
| `make test-model-long`, `make test-ntt-long`, `make test-auto-long`, `make test-bconv-long`, `make test-seq-perf` | longer unit and model runs |
| `make synth-UNIT`, `make synth` | synthesis and slow-corner timing of one unit (`SYN_PARAMS` reduces its lane count), or of the full-size gb_top |
| `make pnr-UNIT`, `make pnr` | the stock OpenROAD flow on ASAP7 through routing and sign-off checks at both corners |
| `make gate-UNIT`, `make gate` | the unit test on the netlist of `make synth-UNIT` with the ASAP7 cell models in Verilator, and reset from unknown state in Icarus (gb_modmul and gb_cmd) |

`make pnr` runs unit by unit, with the 4 MiB scratchpad configuration
(`SPAD_ROWS` = 304), from one flow configuration and one SDC in `syn/`,
because the whole block is far above 40,000 cells. The flow is described in
the Implementation chapter of the user guide.

`bash .ci/run` is the CI entry point and the test command. It checks that the
tools it needs are on the path (Verilator 5.05x, slang, Yosys with
`read_slang`, Verible), installs the distribution packages it calls (make,
g++, python3, coreutils and ccache), runs `make lint` and `make elab` beside
`make test` and then `make mutants`, and compiles through ccache. The tests
need only Python's standard library.

The documentation is in `doc/`: the interface specification
(`doc/interface.rst`, everything seen at the ports and registers), the
arithmetic, the microarchitecture and one chapter per unit. The software
register header is `sw/gb_regs.h`.

## Measured results

Every figure below was measured in this repository by the make target named
beside it. Targets are the requirements' figures. Where a run used an earlier
state of the design than this revision, the row says so.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| KS job, N = 2^12, l = 3, K = 2, dnum = 2, with / without rescale | 10,822 / 11,061 cycles, bit-exact | | `test-top-ks` |
| use case 1 at N = 2^12: every legal level 1..24 and dnum in {1,2,3,4,6} | 106 legal pairs bit-exact, the 14 with alpha > K rejected (run before the rotation overlap in gb_seq) | all legal pairs bit-exact | `test-top-long` (top_uc1_sweep) |
| use case 1 at N = 2^13, with and without rescale | 212 legal jobs bit-exact, the 28 with alpha > K rejected, on the design before this revision's NTT, DMA and sequencer changes; on this revision the run was stopped at 171 of the 212, all bit-exact so far, and 28 rejections | all legal pairs bit-exact | `test-top-uc1-13` |
| use case 1, reference model: CRT error of c0' + c1'*s at N = 2^12 and 2^13 | 90 to 200 against a bound of 780 (plain) and 845 (fused) at K = 12 | within the stated bound | `test-model-long` |
| key switches at N = 2^14, 2^15, 2^16; largest KS job (N = 2^16, l+1 = 48, K = 12, fused) | bit-exact; 2,409,639 cycles from doorbell to record for the largest | bit-exact | `test-top-rings` |
| corner cases: dnum = 1, short last digit, rescale at level 1, every input at q-1 under primes just below 2^36 | bit-exact | bit-exact | `test-top-corners` |
| random soak: four queues of KS, relinearization and ROT jobs, loads, pauses, drains, aborts, overlapping outputs and injected AXI errors, under random latency and backpressure | seeds 1 and 2 on both builds, 112 descriptors, every record and output as the model gives; while it was written, about 30 seeds and 1,068 descriptors, whose failures led to the fixes F-1, F-2 and F-4 of the review table | | `test-top-rand` |
| random soak, long run at the 4 MiB scratchpad, on commit a03b269 | seeds 101 to 114 on the KS build (1,456 descriptors) all pass; seeds 101 to 110 on the KSR build (1,040 descriptors) pass except seed 107, which hangs on a lost DESC_ERROR record (see Known issues); 3 to 29 minutes per seed on a loaded machine | | `test-top-rand-long` |
| launch limits, rotation output ranges, record write errors, a full ring during an abort | 5 of 5 as specified; jobs that fill the scratchpad exactly bit-exact | | `test-top-long-rules` |
| commit racing a launch on the same slot | 49 launches swept across commits, each exact under its record's generation; cover point hit twice | | `test-top-commit-race` |
| use case 2, back-to-back KS at N = 2^13, l = 23, dnum = 3, K = 8, 300-cycle memory | 78,724 cycles per job, NTT utilization 78.4 %, 10 of 10 bit-exact (utilization target missed) | at most 80,000 cycles, at least 85 % | `test-top-perf` |
| use case 2 with functional unit models (not the RTL datapath) | 68,024 cycles per job, NTT busy 99.7 % | | `test-seq-perf` |
| use case 3, random commits under traffic on four queues | 200 jobs, each bit-exact under its own generation, no commit lost, illegal images rejected; at most 17 extra idle cycles per slot change | at most 1,500 | `test-top-uc3` |
| use cases 4 and 5: abort beside three queues, during drain, while waiting for a region, of a parked and of a loading parameter load; SLVERR and DECERR on every read port, a write error, a descriptor fetch error | records, queue state, slot references and freed regions as specified, other queues and next jobs bit-exact | | `test-top-ks`, `test-top-uc45` |
| rotation jobs: R = 1, 2, 8 at N = 2^12, R = 2 at N = 2^13, 17 launch checks, a key error in the fifth of eight rotations, abort mid-rotation, read and write errors | bit-exact, ROTS_DONE and records as specified | | `test-top-ksr` |
| largest rotation job (N = 2^16, l+1 = 48, K = 12), R = 1 | bit-exact, 3,595,301 cycles (run before the digits were kept across rotations) | runs | `test-top-rot-long` |
| use case 6, eight hoisted rotations against eight separate KS jobs on the rotated inputs, 300-cycle memory | 393,824 against 586,346 cycles, 67.2 % (target missed), bit-exact | at most 55 % | `test-top-uc6` |
| use case 6 with functional unit models (not the RTL datapath) | 315,377 cycles, 58.0 % of eight back-to-back key switches | at most 55 % | `test-seq-perf` |
| NTT butterfly utilization, back-to-back limbs, N = 2^12 / 2^13 | 100.0 % / 96.3 % (431 cycles per limb at 2^13) | | `test-ntt` |
| DMA read rate per port at 500 cycles of latency, random backpressure | 0.979 to 0.980 beats per cycle | at least 0.95 | `test-dma` |
| DMA write rate at 500 cycles of latency | 0.978 beats per cycle | | `test-dma` |
| key expansion rate, 24 lanes busy | 167.91 bytes per cycle | 168 | `test-kexp` |
| scratchpad grant bound | 27 cycles, reached in a directed case | the stated bound | `test-spad`, `formal-spad` |
| automorphism, cycles per line back to back | 1.007 to 1.014 | | `test-auto` |
| parameter load, N = 2^12 with 5 primes / full N = 2^16 image | 978 / 6,997 cycles | | `test-param` |
| line and branch coverage per unit | at least 91.7 % of lines and 97.1 % of branches in every unit (before the random soak and this revision's fixes in gb_cmd and gb_seq) | 90 % | `coverage` |
| synthesis, worst setup slack at the slow corner | see the table below | no negative slack | `synth-UNIT` |
| gate-level checks of the synthesized gb_modmul and gb_cmd netlists, without the bound checkers | unit tests pass on both (24 of 24 cases, 5,187 checks); from unknown state in Icarus gb_cmd's AXI4-Lite slave is idle and irq low during the 16-cycle reset, every control output is known after it, and the first products and register reads after it are correct | every control output known after reset | `gate-modmul`, `gate-cmd` |
| gb_modmul layout: routed, router DRC, setup and hold slack at the slow / fast corner | 0 DRC, setup +536 / +1,313 ps, hold +89 / +35 ps | no violation, no negative slack | `pnr-modmul` |
| CI (`bash .ci/run`) on a loaded shared machine | 18 minutes on eight cores (186 checks, 0 failed); 56 minutes on two cores with `taskset` (185 checks, 0 failed) | about 15 minutes on eight cores, well inside 120 on two | `.ci/run` |

Synthesis at the slow corner against 2,778 ps, after pre-placement
buffering. Units marked reduced were synthesized with fewer identical lanes
through `SYN_PARAMS`, because full size does not fit this machine's memory or
time. The NTT engine was timed hierarchically: each block is synthesized on
its own and written out as a slow-corner timing model, which the parent run
links, and a parent's cells count each model as one cell.

| unit | size | cells | area (µm²) | flops | RAM macros | worst slack | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| gb_modmul | full | 23,737 | 2,962 | 1,019 | 0 | +446 ps | `synth-modmul` |
| gb_cmd | full | 28,542 | 3,898 | 4,666 | 0 | +369 ps | `synth-cmd` |
| gb_param | full | 126,102 | 130,370 | 3,877 | 492 | +517 ps | `synth-param` |
| gb_seq, KSR = 1 | full | 72,271 | 13,524 | 10,055 | 16 | +522 ps | `synth-seq` |
| gb_dma | full | 191,130 | 44,805 | 45,829 | 64 | +726 ps | `synth-dma` |
| gb_auto | full | 357,041 | 54,287 | 19,767 | 201 | +841 ps | `synth-auto` |
| gb_ntt_bfly | full | 25,113 | 3,435 | 2,046 | 0 | +899 ps | `synth-ntt_bfly` |
| gb_ntt_sched, gb_ntt_lead | full | 935 / 17,456 | 110 / 2,327 | 66 / 3,008 | 0 | +403 / +555 ps | `syn-ntt-ctrl` |
| gb_xpose | full | 486,755 | 272,254 | 18,461 | 144 | +1,240 ps | `synth-xpose` |
| gb_twid | full, 174 multiplier models | 157,360 | 542,498 | 33,371 | 0 | +1,042 ps | `synth-twid` |
| gb_ntt | full, 128 butterfly models and the gb_xpose and gb_twid models | 25,563 | 1,272,282 | 4,488 | in gb_xpose | +955 ps | `synth-ntt` |
| gb_bconv | reduced, 8 of 256 lanes | 172,924 | 22,118 | 13,695 | 0 | +418 ps (before the lane groups) | `synth-bconv` |
| gb_kmac | reduced, 4 of 64 lanes | 242,800 | 31,890 | 21,453 | 0 | +360 ps (before the lane groups) | `synth-kmac` |
| gb_mdown | reduced, 4 of 64 lanes | 253,207 | 33,107 | 20,214 | 0 | +448 ps | `synth-mdown` |
| gb_kexp | reduced, 8 of 24 lanes | 333,554 | 60,124 | 37,651 | 208 | +849 ps | `synth-kexp` |
| gb_spad | reduced, 304 rows, 1 of 32 coefficients per bank | 229,911 | 552,343 | 11,046 | 192 | +316 ps | `synth-spad` |

The proofs that were run:

| proof | result | make target |
| --- | --- | --- |
| gb_param_ctrl: no mixed generation, no reference-count underflow, no lost commit, a cancelled load never commits | unbounded pass (abc pdr), 2 queues, 2 slots | `formal-param` |
| gb_cmd: per-queue record order, nothing lost or duplicated, an abort ends only after its load's record | unbounded pass (k-induction at depth 4), four queues | `formal-cmd` |
| gb_spad: every grant within the bound, one grant per group | unbounded pass at the full 13 requesters and 12 groups (k-induction at depth 1, smtbmc with yices, 79 s of wall time) and at 5 and 7 requesters, and a cover of the 27-cycle wait at 13 | `formal-spad` |

Besides CI, these longer targets were run on this revision, some before its
last fixes in gb_cmd and gb_seq: `test-top-rings`, `test-top-corners`,
`test-top-long-rules`, `test-top-uc3`, the one-limb-ring and KSR parts of
`test-top-long`, `top_rot_n16_r1` of `test-top-rot-long`, `test-ntt-long`,
`test-seq-perf`, `coverage`, `formal-param`, `formal-cmd`, `formal-spad`,
`syn-ntt-ctrl` and every `synth-UNIT` run in the table. `test-top-uc1-13`
and the use-case-1 sweep of `test-top-long` were stopped part-way (see Known
issues). `test-top-perf`, `test-top-uc6`, `test-top-uc45`,
`test-top-commit-race`, `test-model-long`, `test-auto-long` and
`test-dma-seeds` ran on the previous revision, before the changes to gb_cmd,
gb_seq, gb_spad, the datapath lane groups and the NTT blocks. `make synth`,
the full `make pnr` and a top-level test on a synthesized netlist have not
been run. The gate-level checks exist for gb_modmul and gb_cmd only and ran on
this revision (`gate-modmul`, `gate-cmd`).

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a failing
check. Failing tests and unkilled mutants are also listed in
`dv/known_failures.txt`, which the test and mutant runners read so that they
report these without failing CI.

- Use case 6 misses its target after two attempts: eight hoisted rotations
  take 67.2 % of eight separate key switches against 55 % (`test-top-uc6`,
  from 110.1 % with the rotations in sequence), and 58.0 % with functional
  unit models (`test-seq-perf`). The remaining serialization is that a rotation's key
  b fetch and key a expansion start only when its accumulator pair frees up,
  although only gb_kmac needs the pair. A rotation job that cannot keep its
  digits runs its rotations one after another on one pair.
- Use case 2 (`test-top-perf`) takes 78,724 cycles per job, inside 80,000,
  but reaches 78.4 % NTT utilization against 85 %, after the NTT redesign and
  one more attempt. The engine holds no command in 11.7 % of cycles because
  gb_seq offers no transform whose sources are complete, and its own losses
  are 9.7 % (NTT chapter, Lost butterfly cycles). Raising gb_seq's limit on
  the younger job's queued transforms from 2 to 3 or 4 did not change the
  figure (78.7 %).
- `top_rot_n16_r8` (N = 2^16, l+1 = 48, K = 12, R = 8, about 30 million
  cycles) was started on this revision and stopped after 3.7 million cycles
  of it, and the rotations on the one-limb-ring build in
  `test-top-rot-long` have not been run. `top_rot_n16_r1` passed.
- Timing: every unit meets 2,778 ps at the slow corner, but the datapath
  units only at reduced lane counts (gb_bconv 8 of 256, gb_kmac and gb_mdown
  4 of 64, gb_kexp 8 of 24, gb_spad one coefficient per bank). Their lanes
  take shared constants from a register per lane group and each reduced run
  holds one group, but the distribution of command fields and read responses
  to every group is not timed at full size. gb_bconv and gb_kmac were not
  synthesized again after the lane groups were added. The NTT engine is
  timed through slow-corner models of its blocks and has not been placed.
  gb_seq was not synthesized again after the ring-depth rule of its buffer
  plan changed (one constant adder and one multiplexer level added) and
  after the bank of a waiting gb_bconv offer was registered.
- `make synth` for the full-size gb_top and `make pnr` beyond gb_modmul have
  not been run. The release check of the synthesized netlist (one top-level
  test, and reset from unknown state in Icarus) has been made only on the
  gb_modmul and gb_cmd netlists, each with its unit test in place of a
  top-level test and without its bound checkers (`gate-modmul`, `gate-cmd`).
- Mutants: M27 (gb_spad) survives and is equivalent by argument only; M30
  (gb_keccak_round) makes the simulator stop on a combinational loop, which
  is not a kill. Both waivers are used, for M07 (gb_cmd) and M16 (gb_kmac),
  also by argument; an eqy run on M07 did not close its induction. M18's line
  left gb_mdown with its hand-written output queue, and M28's line left
  gb_spad's arbiter, so their rows were dropped; M33 was written for the new
  arbiter. M31 and M32, drawn for the rotation path of gb_seq, run against
  gb_seq's unit test, not against the top-level rotation tests, because a
  top-level build for each mutant does not fit CI's time.
- The fault behind gb_seq_chk's `a_bconv_hold` (review table, F-4) was
  reproduced only with an earlier revision of the random soak, which is not
  kept. No directed test of it exists; the checker watches the handshake in
  every simulation.
- `test-top-rand-long` (24 seeds of 100 descriptors) has been run only in
  part, on commit a03b269: seeds 101 to 114 on the KS build and 101 to 110
  on the KSR build. Seeds 115 to 124 (KS) and 111 to 124 (KSR) were not run.
  The soak never reaches TOO_LARGE and does not write to status records with
  errors; `test-top-long-rules` covers both.
- KSR seed 107 of the soak fails (`test-top-rand-ksr107`). Queue 3 holds a
  PARAM_LOAD at index 34 and a ROT at index 35 whose first descriptor fetch
  gets an error response. The load commits and writes its record, then the
  queue stops in PAUSED with FETCH_ERROR set (Q_STATUS 0x12, Q_CONS 35), but
  no DESC_ERROR record for index 35 is ever written (S_PROD stays at the 106
  records taken), so the host never learns why the queue stopped. The
  interface specification requires the DESC_ERROR record. The same fault on
  index 29, a PARAM_LOAD that followed a ROT, gave its record. The case was
  not reduced below 100 descriptors, and whether the fetch of index 35 ran
  ahead while the load was in flight was not observed.
- Use case 1 at N = 2^13 (`test-top-uc1-13`) was stopped at 171 of its 212
  legal jobs on this revision (all bit-exact so far), and the use-case-1
  sweep at N = 2^12 in `test-top-long` was stopped at 119 of its 123
  records, before it reports bit-exactness. Both completed on the design
  before this revision's NTT, DMA and sequencer changes.
- The checks of gb_seq's bound checker and its testbench that a write-back
  follows the job's reads count input reads only, because the next rotation's
  key b and c reads are in flight during a rotation's write-back by design.
  The per-rotation rule is covered end to end by the rotation error tests.
- Key expansion runs at 167.91 bytes per cycle, 99.95 % of 168, because a lane
  is offered one cycle after it goes idle and loses a round when two lanes
  finish in the same cycle. Its test accepts this with a stated tolerance.
- The DMA write engine keeps one scratchpad line read in flight, so
  write-back holds one beat per cycle only while reads are granted within
  about nine cycles on average (0.978 at 60 % grants in `test-dma`). This has
  not been measured at the top level.
- Legality checks do not test primality, so a composite q that passes the
  table and root checks is accepted.
- `make coverage` is not in CI, and the checkers hold few cover points;
  there is no list of test-plan cover points.
- CI was timed only on a machine loaded by other builds. The two-core run
  was made on the code before this revision's last fixes, when the soak
  still waited out its 400,000-cycle stall limit on a then-listed failure
  (20 of its 56 minutes went to the soak). It has not been timed on an idle
  two-core machine.
- The NTT engine's resident-limb organization and the DMA buffer organization
  changed after the design review and have not had a review of their own.
- gb_ntt.v holds about 630 lines of logic, slightly over the 600-line split
  guideline.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | `include/gb_defs.vh`, `common/` (multiplier, FIFO, RAM wrappers), `units/`, `sva/` (bound checkers), `gb_top.v`, file lists |
| `dv/` | `model/` (C++ reference model), `py/` (generator and CRT checks), `top/` (top-level harness), `unit/` (unit testbenches), `gate/` (gate-level reset checks), `formal/`, `mutants/`, `scripts/`, `tests/cases/` |
| `doc/` | user guide in reStructuredText |
| `syn/` | synthesis and layout configuration for the OpenROAD flow |
| `sw/` | C register header |
