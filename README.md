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
  accumulator pairs when the scratchpad has room, with its key b fetch and
  key a expansion running ahead of the key inner product across rotations,
  and otherwise repeats the ModUp for every rotation on one pair.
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
| `make mutants-eqy` | eqy equivalence proofs of the surviving mutants that are waived as equivalent (not in CI) |
| `make coverage` | line and branch coverage per unit of `make test` against 90 %, and the hits of the test plan's cover points over `make test` and the long targets named in `COV_LONG` (not in CI) |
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
arithmetic, the microarchitecture, one chapter per unit, and the
Verification chapter with the test plan. The software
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
| use case 2, sustained KS at N = 2^13, l = 23, dnum = 3, K = 8, 300-cycle memory with random backpressure, records 4 to 22 of 24 | 70,969 / 71,033 / 70,881 cycles per job, NTT utilization 93.9 % / 93.9 % / 93.9 % by NTT_BUSY (93.8 % / 93.7 % / 93.9 % by 66,560 busy cycles per job) with `TOP_SEED` 1 / 2 / 3, 24 of 24 bit-exact on each | at most 80,000 cycles, at least 85 % | `test-top-perf` |
| use case 2 with functional unit models (not the RTL datapath) | 68,024 cycles per job, NTT busy 99.7 % | | `test-seq-perf` |
| use case 3, random commits under traffic on four queues | 200 jobs, each bit-exact under its own generation, no commit lost, illegal images rejected; at most 17 extra idle cycles per slot change | at most 1,500 | `test-top-uc3` |
| use cases 4 and 5: abort beside three queues, during drain, while waiting for a region, of a parked and of a loading parameter load; SLVERR and DECERR on every read port, a write error, a descriptor fetch error | records, queue state, slot references and freed regions as specified, other queues and next jobs bit-exact | | `test-top-ks`, `test-top-uc45` |
| rotation jobs: R = 1, 2, 8 at N = 2^12, R = 2 at N = 2^13, 17 launch checks, a key error in the fifth of eight rotations, a key error in a pass fetched ahead of the write-back, abort mid-rotation and while the key traffic runs ahead, read and write errors | bit-exact, ROTS_DONE and records as specified | | `test-top-ksr` |
| largest rotation job (N = 2^16, l+1 = 48, K = 12), R = 1 | bit-exact, 3,595,301 cycles (run before the digits were kept across rotations) | runs | `test-top-rot-long` |
| use case 6, eight hoisted rotations against eight separate KS jobs on the rotated inputs, 300-cycle memory with random backpressure, each timed from doorbell to record | 326,247 against 581,446 cycles, 56.1 % on `TOP_SEED=1` (target missed), bit-exact; the input read once and 608 transforms; 62.8 % with the key traffic running ahead but without the per-port read limit of use case 2, 67.2 % before the run-ahead | at most 55 % | `test-top-uc6` |
| use case 6 with functional unit models (not the RTL datapath) | 284,565 cycles, 52.3 % of eight back-to-back key switches (58.0 % before the key traffic ran ahead) | at most 55 % | `test-seq-perf` |
| NTT butterfly utilization, back-to-back limbs, N = 2^12 / 2^13 | 100.0 % / 96.3 % (432 cycles per limb at 2^13) | | `test-ntt` |
| DMA read rate per port at 500 cycles of latency, random backpressure | 0.979 to 0.980 beats per cycle | at least 0.95 | `test-dma` |
| DMA write rate at 500 cycles of latency | 0.978 beats per cycle | | `test-dma` |
| key expansion rate, 24 lanes busy | 167.91 bytes per cycle | 168 | `test-kexp` |
| scratchpad grant bound | 27 cycles, reached in a directed case | the stated bound | `test-spad`, `formal-spad` |
| automorphism, cycles per line back to back | 1.007 to 1.014 | | `test-auto` |
| parameter load, N = 2^12 with 5 primes / full N = 2^16 image | 978 / 6,997 cycles | | `test-param` |
| line and branch coverage per unit | at least 91.7 % of lines and 97.1 % of branches in every unit (before the random soak and this revision's fixes in gb_cmd and gb_seq) | 90 % | `coverage` |
| test plan cover points (Verification chapter), over `test-top-ks`, `test-top-ksr`, `test-top-rand`, `test-spad`, `test-top-commit-race`, `test-top-long-rules` and `test-top-corners` | 77 of 100 hit, 70 of them by the four tests of `make test` | every point | `coverage` |
| synthesis, worst setup slack at the slow corner | see the table below | no negative slack | `synth-UNIT` |
| gate-level checks of the synthesized gb_modmul and gb_cmd netlists, without the bound checkers | unit tests pass on both (24 of 24 cases, 5,187 checks); from unknown state in Icarus gb_cmd's AXI4-Lite slave is idle and irq low during the 16-cycle reset, every control output is known after it, and the first products and register reads after it are correct | every control output known after reset | `gate-modmul`, `gate-cmd` |
| gb_modmul layout: routed, router DRC, setup and hold slack at the slow / fast corner | 0 DRC, setup +536 / +1,313 ps, hold +89 / +35 ps | no violation, no negative slack | `pnr-modmul` |
| gb_ntt_bfly layout (25,113 cells, core 8,552 µm², 41 % utilization): routed, router DRC, setup and hold slack at the slow / fast corner | 0 unrouted nets, 0 DRC, setup +841.7 / +1,876.7 ps, hold +13.5 / +13.4 ps | no violation, no negative slack | `pnr-ntt_bfly` |
| CI (`bash .ci/run`) on a loaded shared machine | 23 minutes on eight cores on this revision's code (203 checks, 0 failed, 2 known failures); 56 minutes on two cores with `taskset` on an earlier revision (185 checks, 0 failed) | about 15 minutes on eight cores, well inside 120 on two | `.ci/run` |

Synthesis at the slow corner against 2,778 ps, after pre-placement
buffering. Every unit is synthesized at full size. Repeated blocks (lane
groups, lanes, bank groups, line slices, butterflies, multipliers) are
synthesized on their own and written out as slow-corner timing models, which
the parent run links, so every path between a parent and its blocks is timed
with its full fanout (Implementation chapter, Timing models). In the rows of
gb_bconv, gb_kmac, gb_mdown, gb_kexp and gb_spad, cells, flip-flops and RAM
macros include those inside the models (`make syn-table` prints them). The
NTT rows count each model as one cell and none of its flip-flops. A block run
that misses only between an input and an output port, which a parent's real
arrival times replace, is marked so.

| unit | size | cells | area (µm²) | flops | RAM macros | worst slack | make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| gb_modmul | full | 23,737 | 2,962 | 1,019 | 0 | +446 ps | `synth-modmul` |
| gb_cmd | full, run with KSR = 0 before the flow set KSR = 1 | 28,542 | 3,898 | 4,666 | 0 | +369 ps | `synth-cmd` |
| gb_param | full | 126,102 | 130,370 | 3,877 | 492 | +517 ps | `synth-param` |
| gb_seq, KSR = 1 | full | 72,271 | 13,524 | 10,055 | 16 | +522 ps | `synth-seq` |
| gb_dma | full | 191,130 | 44,805 | 45,829 | 64 | +726 ps | `synth-dma` |
| gb_auto | full | 357,041 | 54,287 | 19,767 | 201 | +841 ps | `synth-auto` |
| gb_ntt_bfly | full | 25,113 | 3,435 | 2,046 | 0 | +899 ps | `synth-ntt_bfly` |
| gb_ntt_sched, gb_ntt_lead | full | 935 / 17,456 | 110 / 2,327 | 66 / 3,008 | 0 | +403 / +555 ps | `syn-ntt-ctrl` |
| gb_xpose | full | 486,755 | 272,254 | 18,461 | 144 | +1,240 ps | `synth-xpose` |
| gb_twid | full, 174 multiplier models | 157,360 | 542,498 | 33,371 | 0 | +1,042 ps | `synth-twid` |
| gb_ntt | full, 128 butterfly models and the gb_xpose and gb_twid models | 25,563 | 1,272,282 | 4,488 | in gb_xpose | +955 ps | `synth-ntt` |
| gb_bconv_mac_group, gb_bconv_reduce_group | full (8 MAC lanes, 2 reducers) | 73,299 / 27,231 | 8,981 / 3,508 | 2,407 / 1,033 | 0 | +721 / +856 ps | `synth-bconv_mac_group`, `synth-bconv_reduce_group` |
| gb_bconv | full, 32 + 32 group models and the constant generator's multiplier model | 3,274,277 | 427,558 | 117,792 | 204 | +866 ps | `synth-bconv` |
| gb_kmac_group | full (4 lanes), 8 multiplier models | 197,038 | 24,659 | 8,191 | 0 | -484 ps (input to output port only) | `synth-kmac_group` |
| gb_kmac | full, 16 group models | 3,324,301 | 489,159 | 167,798 | 816 | +808 ps | `synth-kmac` |
| gb_mdown_group | full (4 lanes), 8 multiplier models | 196,878 | 24,750 | 8,588 | 0 | -297 ps (input to output port only) | `synth-mdown_group` |
| gb_mdown | full, 16 group models and the scale multiplier model | 3,333,706 | 458,732 | 176,007 | 408 | +890 ps | `synth-mdown` |
| gb_kexp_lane | full | 32,660 | 4,669 | 4,407 | 0 | +759 ps | `synth-kexp_lane` |
| gb_kexp | full, 24 lane models | 860,812 | 161,570 | 108,231 | 144 | +245 ps | `synth-kexp` |
| gb_spad_bank_group, gb_spad_slice | full, 304 rows | 59,481 / 179,302 | 227,732 / 18,813 | 9,217 / 7,200 | 80 / 0 | +81 / +1,486 ps | `synth-spad_bank_group SYN_SPAD_ROWS=304`, `synth-spad_slice` |
| gb_spad | full coefficients, 304 rows (the depth of `make synth`), 12 bank group and 32 slice models | run started, not finished in this revision | | | | | `synth-spad SYN_SPAD_ROWS=304` |

The proofs that were run:

| proof | result | make target |
| --- | --- | --- |
| gb_param_ctrl: no mixed generation, no reference-count underflow, no lost commit, a cancelled load never commits | unbounded pass (abc pdr), 2 queues, 2 slots | `formal-param` |
| gb_cmd: per-queue record order, nothing lost or duplicated, an abort ends only after its load's record | unbounded pass (k-induction at depth 4), four queues | `formal-cmd` |
| gb_spad: every grant within the bound, one grant per group | unbounded pass at the full 13 requesters and 12 groups (k-induction at depth 1, smtbmc with yices, 79 s of wall time) and at 5 and 7 requesters, and a cover of the 27-cycle wait at 13 | `formal-spad` |

Besides CI, these longer targets were run. On this revision's RTL:
`test-top-uc6` (`TOP_SEED=1`), `test-top-perf` (`TOP_SEED` 1, 2 and 3),
`test-seq-perf`, `formal-spad`, `pnr-ntt_bfly`, and `test-seq`,
`test-top-ks` and `test-top-ksr` beside CI. On the branches merged into it,
each before the merge: `test-top-perf` with `TOP_SEED` 1, 2 and 3 (with the
use-case-2 changes, before the rotation run-ahead), `gate-modmul`,
`gate-cmd`, `mutants-eqy`, the full-size `synth-UNIT` runs of gb_bconv,
gb_kmac, gb_mdown, gb_kexp and the gb_spad blocks, `test-top-commit-race`,
`test-top-long-rules` and `test-top-corners` (with coverage), and 24 seeds
of `test-top-rand-long` on commit a03b269. On earlier revisions, before the
changes to gb_seq, gb_dma, gb_twid and the datapath lane groups:
`test-top-rings`, `test-top-uc3`, the one-limb-ring and KSR parts of
`test-top-long`, `top_rot_n16_r1`, `test-ntt-long`, `test-top-uc45`,
`test-model-long`, `test-auto-long`, `test-dma-seeds`, `formal-param`,
`formal-cmd`, `syn-ntt-ctrl` and the other `synth-UNIT` rows of the table.
`make synth`, `test-top-uc1-13` and the use-case-1 sweep of `test-top-long`
as a whole, the rest of `test-top-rand-long`, `top_rot_n16_r8`, the full
`make pnr` and a top-level test on a synthesized netlist have not been run
(see Known issues).

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a failing
check. Failing tests and unkilled mutants are also listed in
`dv/known_failures.txt`, which the test and mutant runners read so that they
report these without failing CI.

- Use case 6 misses its target after its attempts: eight hoisted rotations
  take 56.1 % of eight separate key switches against 55 % (`test-top-uc6`,
  `TOP_SEED=1`, 326,247 against 581,446 cycles), after 110.1 %, 67.2 % and,
  with the key traffic running ahead across rotations, 62.8 %. The run with
  `TOP_SEED=2` has not been made on this revision. The key ports now run back
  to back from the job's start: each carries its 221,184 key b beats in
  about 280,000 cycles, at about 0.8 beats per cycle under the memory model's
  random backpressure. The ModDown and write-back of the last rotation (about
  45,000 cycles) follow, so the job cannot end much before 325,000 cycles
  under this memory model while eight separate key switches take about
  72,700 each. The remaining cause is therefore the key b traffic itself.
  A rotation job that cannot keep its digits runs its rotations one after
  another on one pair.
- `top_rot_n16_r8` (N = 2^16, l+1 = 48, K = 12, R = 8, about 30 million
  cycles) was started on this revision and stopped after 3.7 million cycles
  of it. `top_rot_n16_r1` passed, and so did the rotations on the
  one-limb-ring build in `test-top-rot-long` (`top_rot`, `top_rot_key_error`,
  `top_rot_mixed`, `top_rot_key_error_ahead`). With one-limb rings the passes
  of a rotation job run one after another, and `top_rot` uses 1,004,598 of
  its 1,200,000-cycle budget there.
- Timing: gb_bconv, gb_kmac, gb_mdown and gb_kexp meet 2,778 ps at full
  size, timed hierarchically with their lane groups or lanes as models. The
  full-size gb_spad run (304 rows, 32 slice and 12 bank group models) was
  synthesized, but its timing had not finished in this revision, and the
  4,864-row depth has not been run. The group runs of gb_kmac and gb_mdown
  miss by 484 and 297 ps, but only from an input port to an output port, on
  a path that the unit run times between its RAM macros. The NTT engine is
  timed through models of its blocks and has not been placed. gb_cmd
  (KSR = 1), gb_seq, gb_param, gb_dma, gb_auto and the NTT blocks were not
  synthesized again, and gb_seq not after the ring-depth rule of its buffer
  plan changed and the bank of a waiting gb_bconv offer was registered.
- `make synth` (gb_top of the KSR build with every unit as its model) has
  not completed: the models of gb_cmd, gb_param, gb_seq, gb_dma, gb_auto and
  the NTT engine, about 1.4 million flattened cells of synthesis, do not fit
  the time of this revision on the shared machine. The release check of the
  synthesized netlist (one top-level test, and reset from unknown state in
  Icarus) has been made only on the gb_modmul and gb_cmd netlists, each with
  its unit test in place of a top-level test and without its bound checkers
  (`gate-modmul`, `gate-cmd`).
- Layout: `pnr-ntt_bfly` is routed and signed off at both corners, like
  `pnr-modmul`. `pnr-cmd` missed twice. The first run stopped in clock tree
  synthesis, where hold repair hit its buffer limit (6,201 buffers, 3,595
  input endpoints still at up to -252 ps) because the ports were timed
  against the ideal clock edge; the ports are now timed against a register
  clock pin (Implementation chapter, Constraints), after which gb_cmd had no
  hold or setup violation after clock tree synthesis. The second run was
  killed by the kernel's out-of-memory handler in detailed routing (8.1 GB,
  with synthesis and simulations sharing the machine). `pnr-ntt_lead` was
  started after `pnr-ntt_bfly` and had not finished when this revision was
  made. The lane groups of gb_bconv, gb_kmac and gb_mdown (73,000 to 197,000
  cells each), a gb_kexp lane, gb_seq and the units too large for this
  machine have not been laid out.
- gb_seq, gb_twid and gb_dma changed after their last synthesis (the
  run-ahead of rotation key traffic, the per-port read limits, two lane
  seeds per cycle and two line reads in the write engine) and were not
  synthesized again.
- gb_seq keeps at most two reads open per port and context because each
  gb_dma read engine queues four limbs behind gb_dma's single command
  register. The two numbers are separate constants in gb_seq_dma_gen and
  gb_dma_rd, and no assertion ties them together, so a change to one can
  bring back the head-of-line blocking without a failing check.
- The interface specification does not yet state four outcomes that a user
  can meet: a DRAIN while Q_SIZE or S_SIZE is zero, a doorbell (Q_PROD write)
  while a queue is aborting, an S_CONS written ahead of S_PROD, and a control
  port access in flight when rst_n falls. No test fixes a behaviour for them.
- Mutants: M27 (gb_spad) survives and is equivalent by argument only. eqy
  did not finish partitioning gb_spad, even at two rows and one coefficient
  per bank, and the first run of the sby miter in `dv/mutants/eqy/M27.sby`
  (`python3 dv/scripts/mutants.py prove M27`) was undecided after 20
  minutes. A second attempt gave the miter to abc pdr, but the miter no
  longer elaborates on this revision: it renames `access_wdata_reg`, which
  gb_spad no longer has (its top level keeps `access_valid_reg` and
  `access_write_reg` but no data register), and yosys stopped with
  `Object access_wdata_reg not found` after 14 minutes of reading and
  flattening on the loaded machine, before the engine started. Neither
  attempt decided anything, and the miter must be rebuilt around the
  register that `write_en` now enables. M30 (gb_keccak_round) makes the
  simulator stop on a combinational loop, which is not a kill. Both waivers
  are used. M07 (gb_cmd) is proved equivalent by `make mutants-eqy`, and M16
  (gb_kmac) is equivalent by argument only. M18's line left gb_mdown with
  its hand-written output queue, and M28's line left gb_spad's arbiter, so
  their rows were dropped; M33 was written for the new arbiter. M31 and M32,
  drawn for the rotation path of gb_seq, and M34 to M37, drawn for its key
  streams and pass control, run in `make mutants` against gb_seq's unit test
  (`test-seq` kills M34 to M37 on this revision, where M36 survived before the
  per-port read limits), because a top-level build for each mutant does not
  fit CI's time. Outside CI, on
  this revision, `mutants.py run-one` ran M31 and M34 to M37 once each
  against the nine rotation tests of `test-top-ksr` (`TOP_TESTS`). M34 to
  M37 were all killed in `top_rot`, the first of them: M34 by the watchdog
  (the job hangs, 1,200,001 cycles), M35 by a failed check after 154,003
  cycles, M36 by `a_dma_in_job` and M37 by `a_pass_order`. M31 survived all
  nine, as it had the seven run on an earlier revision, and M32 was not run
  again. Both are killed by `top_long_rot_ranges` of `test-top-long-rules`
  (an overlapping output range accepted with status OK).
- The fault behind gb_seq_chk's `a_bconv_hold` (review table, F-4) has a
  directed test, `top_review_abort_pair_sweep`
  (`make test-top-ksr TOP_TESTS=top_review_abort_pair_sweep`, 16 offsets,
  `+offsets=N` for more). It aborts a ROT job and an in-place KS job in the
  two contexts with the second abort 0 to 150 cycles after the first, and it
  passed with 16 offsets on seed 1 and with 32 offsets on seed 2 (48 abort
  pairs). Whether a gb_bconv SETUP offer was
  waiting when the other context freed its bank cannot be seen at the ports
  and no cover point counts it, so the test reaches the case only by the
  spread of its offsets.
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
- The DMA write engine keeps two scratchpad line reads in flight, so
  write-back holds one beat per cycle while reads are granted within about
  20 cycles on average (0.978 at 60 % grants in `test-dma`). At the top level
  each rotation of use case 6 writes its 26,496 beats in about 33,100 cycles,
  0.8 beats per cycle, the rate the memory model's write backpressure allows
  (`test-top-uc6`, this revision).
- Legality checks do not test primality, so a composite q that passes the
  table and root checks is accepted.
- `make coverage` is not in CI. Its last run covered only `test-top-ks`,
  `test-top-ksr`, `test-top-rand` and `test-spad` of `make test`, with
  `test-top-commit-race`, `test-top-long-rules` and `test-top-corners`, so
  the line and branch figures above were not measured again. These 23 test
  plan points were not hit: `c_status_param_read`, `c_k_6`, `c_k_7`, `c_k_8`,
  `c_k_11`, `c_ring_15`, `c_ring_16`, `c_rot_r6`, `c_rot_r7`,
  `c_abort_launch`, `c_grant_aged`, and 12 of the `c_rderr_*` read-error
  points (every ModDown-phase error, DECERR on the key ports and in the
  ciphertext port's key inner product phase, SLVERR on key port 1 in ModUp).
  The Verification chapter gives the reason for each.
- CI was timed only on a machine loaded by other builds: 23 minutes on
  eight cores on this revision's code, against an aim of about 15. The
  two-core run (56 minutes) was made on an earlier revision, and CI has not
  been timed on an idle two-core machine.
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
