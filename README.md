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
256 coefficients. gb_seq is the only unit that decides what runs. It issues
limb-sized commands to each unit and tracks their completions.

## Features

- Two builds from one top, `gb_top`: KS (`rtl/gb_ks.f`), relinearization and
  key switching with and without fused rescale, and KSR (`rtl/gb_ksr.f`),
  which adds gb_auto and hoisted rotation jobs of up to eight rotations. Both
  are bit-exact to the C++ reference model in the top-level tests.
- A rotation job keeps its extended digits across rotations. When the
  scratchpad has room it overlaps consecutive rotations on two accumulator
  pairs, keeps c0 resident and runs its key traffic ahead of the key inner
  product. Otherwise it repeats the ModUp for every rotation on one pair.
- Four job queues with doorbells, pause, drain and abort, a status ring with
  a phase bit, a level interrupt and performance counters (gb_cmd). An abort
  also cancels its queue's parameter load if that load has not committed.
- Eight double-buffered parameter slots with CRC-32 and legality checks,
  generation tags and reference counts (gb_param).
- A 128-butterfly NTT engine with an on-the-fly twiddle generator and a
  transpose buffer of four blocks, NTT and INTT from 2^12 to 2^16 (gb_ntt,
  gb_twid, gb_xpose). An N = 2^13 limb stays resident in two block buffers
  through all of its stages.
- Basis conversion with 80-bit lazy accumulation over up to 13 sources, the
  key inner product, and ModDown with the fused rescale (gb_bconv, gb_kmac,
  gb_mdown).
- On-chip key-a expansion with 24 SHAKE128 lanes (gb_kexp).
- Three AXI4 512-bit masters with 32 outstanding 16-beat bursts per port and
  line buffers in register-file macros (gb_dma), and the 64 MiB scratchpad
  with its aging arbiter (gb_spad).

## Release status

This revision is the candidate for release 1.0 and has not been released.
Every feature above is in both builds, no data corruption or hang is known,
and the faults found by the design reviews and the random soak are fixed
(Design review chapter). The design RTL is that of commit de1c067 with four
changes of logic. Three are in the region plan of gb_seq_ctx: the resident-c0
region tried on its own size (51e905b), the region request held while the
free space changes, so that a job that waits behind another takes the plan
of the space freed (c422b7f), and the plan made from a register of the free
space (729949f), which a layout miss asked for. The fourth stops the
image read of a parameter load that an abort cancels, and holds the load's
ABORTED record until the bursts already issued have returned (gb_dma_ct,
gb_param_load and gb_param_ctrl, 0f8a316). The other changes are layout
parameters and named footprints proven equivalent at their defaults. CI
measures coverage and runs the proofs on this revision. The long targets of
Measured results ran on de1c067, and five of them ran again on fb7e329 and
c422b7f (Known issues). The release is held back by the layout, which has
signed off 23 of the 30 layout forms on the present RTL (Known issues).

## Running the tests

`bash .ci/run` is the CI entry point and the test command. It installs make,
g++, python3, coreutils, util-linux and ccache where they are missing, and
fails unless the image's Verilator (5.050 to 5.099) with verilator_coverage,
slang, Yosys with yosys-abc, eqy, sby with yosys-smtbmc, Yices, Boolector and
Bitwuzla, Verible, stdbuf and flock are on the path. In the background it runs
`make lint`, `make elab` and `make formal`, whose seven SymbiYosys proofs
each have a wall-clock limit and print their engine and whether they are
unbounded or bounded at a stated depth. In the foreground it runs `make test
COVERAGE=1`, where every test runs on a build with line and user coverage
and each top-level model is built once and shared by the entries of its
build, then `make coverage COV_REUSE=1`, which merges that data without
building again, and then `make mutants`. The test step fails when a test fails, and the coverage step fails when a
unit is below 90 % of lines or branches, an exclusion has no reason or its
lines do not occur exactly once in its file, a test
writes no data, or `make test` misses a point of the test plan. A point
listed in `dv/coverage/long_points.tsv` with its long target and reason
would be exempt, and that list is empty. A step that ends without its
`N passed, N failed` line counts as failed. A test listed in
`dv/known_failures.txt` is reported and does not fail the run. The scripts
need only Python's standard library.

## Make targets

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on every build in `BUILDS` (default `ks ksr`), the Verible format check of every RTL, checker and include file, and a compile check of `sw/gb_regs.h` |
| `make elab` | Yosys elaboration of every build at `SPAD_ROWS` = 304 and of every module that no build reads; fails on a latch, a logic loop, or an undriven or multiply driven net |
| `make test` | the twelve unit tests, the model's self-checks, the memory model's self-test, the quick top-level suite on every build (`test-top-ks`, `test-top-ksr`) with key switches at N = 2^14, 2^15 and 2^16, the short directed tests of the test plan (`test-top-ksr-plan`, `test-top-ks-plan`) and two seeds of the random soak on both builds (`test-top-rand`), and with `COVERAGE=1` each on its coverage build |
| `make coverage` | line and branch coverage per unit of `make test` against 90 %, and the hits of the test plan's cover points over `make test` and the long targets in `COV_LONG`, keeping the data of tests already run with `COV_REUSE=1` |
| `make formal` | the SymbiYosys proofs of gb_param, gb_cmd and gb_spad, each with a wall-clock limit |
| `make mutants`, `make mutants-eqy` | every row of the mutant table against its unit test or the elaboration check, with the proofs of M07 (eqy), M16 and M27 (sby), and the three proofs alone |
| `make test-top-long` | the long suite of the KS build (use case 1 at N = 2^12, use cases 3 and 5, the corner, long-rule and cover-point tests and the probes), the quick suite at 500 cycles of memory latency, one-limb rings and three KSR tests |
| `make test-top-uc1-13` | use case 1 at N = 2^13 on the full scratchpad, split by `UC_SHARD` and `UC_SHARDS` |
| `make test-top-rings`, `make test-top-corners` | key switches at N = 2^14 to 2^16 ending with the largest KS job, and the corner cases |
| `make test-top-perf`, `make test-top-uc3`, `make test-top-uc45`, `make test-top-uc6` | use case 2, use case 3, use cases 4 and 5, use case 6 |
| `make test-top-rand-long`, `make test-top-rand-ksr107` | the random soak over seeds 101 to 124 of 100 jobs on both builds, and KSR seed 107 alone |
| `make test-top-long-rules`, `make test-top-commit-race` | launch limits, rotation output ranges and status-ring rules, and launches swept across a commit on their slot |
| `make test-top-probe` | the port and register probes of the Verification chapter on every build in `PROBE_BUILDS` |
| `make test-top-rot-long` | the largest rotation jobs, a job whose kept digits would pass the nine-bit region offsets, a job that repeats its ModUp, and rotations with one-limb rings |
| `make test-top-review` | the directed tests of the design review findings on the 4 MiB KSR build |
| `make test-top-rot-n16-r8` | `top_rot_n16_r8` alone on a savable build with `ROT_THREADS` threads, with checkpoints, continued from the latest with `RESUME=1` |
| `make test-top-resident` | the rotation error and abort tests on the full scratchpad, where their jobs keep c0 resident |
| `make test-top-cov-long`, `make test-top-cov-rings` | directed tests of cover points, and `top_ring_15` and `top_ring_16` without the largest job |
| `make test-UNIT`, `make model-UNIT` | one unit test (for example `test-dma`, `test-kexp`), and the synthesis model of one unit |
| `make test-model-long`, `make test-ntt-long`, `make test-auto-long`, `make test-bconv-long`, `make test-dma-seeds`, `make test-seq-perf` | longer model and unit runs |
| `make synth-UNIT`, `make synth`, `make syn-table` | synthesis and slow-corner timing of one unit or of the full-size KSR `gb_top`, and the synthesis rows |
| `make pnr-UNIT`, `make pnr`, `make pnr-table` | layout of one form or of every form, through routing and sign-off at both corners, and the layout rows; `make pnr` goes on after a failed form and fails at the end unless every row is signed off |
| `make pnr-forms`, `make pnr-cts-UNIT`, `make equiv-UNIT` | the layout forms of each RTL module, a form's clock tree before repair, and a Yosys proof that a unit is equivalent to an earlier commit |
| `make gate-UNIT`, `make gate` | the unit test of gb_modmul or gb_cmd on its netlist in Verilator, and its reset from unknown state in Icarus |
| `make gate-top-synth`, `make gate-top` | the KSR top level with the gb_cmd, gb_seq and gb_param netlists: four top-level tests (`gate-top-sim`) and reset from unknown state (`gate-top-reset`) |

`make pnr` runs unit by unit with the 4 MiB scratchpad configuration
(`SPAD_ROWS` = 304), from one flow configuration and one SDC in `syn/`,
because the whole block is far above 40,000 cells. Each run is kept under
about 35,000 cells, to route in the memory of a 23 GB machine, so a unit is
laid out whole, at a reduced size set by its parameters, or as its blocks.
The Implementation chapter (Layout) lists the 30 forms.

## Measured results

Each figure was measured by the make target beside it on the revision named.
Targets are the requirements' figures. The long runs were made on e032b15,
whose design RTL is that of de1c067, except the rows that name a later
revision. The design RTL has changed since de1c067 in the region plan of
gb_seq_ctx, which changes when and how a job's region is placed, and in the
stop of a cancelled load's image read (Release status), so the runs on
e032b15 are of the earlier plan. Use cases 3, 4 and 5 and the netlist runs
ran on this revision's RTL (e243af0). `make test` runs the quick suites
and the region-plan tests on this revision. The runs by revision are in the
Verification chapter (Results), and the synthesis and layout of every unit
in the Implementation chapter (Results, Layout).

| figure | measured | target | make target | revision |
| --- | --- | --- | --- | --- |
| quick top-level suites, the short directed tests of the test plan and the short soak, on coverage builds | every entry passes; in CI on eight cores `test-top-ks` 536 s, `test-top-ksr` 790 s, `test-top-ksr-plan` 943 s, `test-top-rand` 579 s | | `test COVERAGE=1` | 04f0158 |
| key switches at N = 2^14, 2^15 and 2^16 on the 4 MiB scratchpad | 56,214 / 106,616 / 128,531 cycles, bit-exact, and l = 1 at 2^16 refused with TOO_LARGE | bit-exact | `test-top-ks` | 3668ab0 |
| use case 1 at N = 2^12, every legal level 1..24 and dnum in {1,2,3,4,6} | 106 legal pairs bit-exact and the 14 with alpha > K rejected (6,137,349 cycles) | all legal pairs bit-exact | `test-top-long` | e032b15 |
| use case 1 at N = 2^13, with and without rescale | 212 legal jobs bit-exact and the 28 with alpha > K rejected, in two shards of 6,161,200 and 6,216,902 cycles | all legal pairs bit-exact | `test-top-uc1-13 UC_SHARDS=2` | e032b15 |
| use case 1 in the model, CRT error of c0' + c1'*s at N = 2^12 and 2^13 | 82 to 208 | within the stated bound (845, fused, K = 12) | `test-model-long` | e032b15 |
| key switches at N = 2^14, 2^15 and 2^16 on the full scratchpad, and the largest KS job (N = 2^16, l+1 = 48, K = 12, fused) | 4 of 4 bit-exact, the largest in 2,270,657 cycles | bit-exact | `test-top-rings` | e032b15 |
| corner cases: dnum = 1, short last digit, rescale at level 1, every input at q-1 under primes just below 2^36 | 4 of 4 bit-exact | bit-exact | `test-top-corners` | e032b15 |
| random soak, seeds 101 to 124 of 100 jobs on both builds | 48 of 48 seeds pass (4,992 descriptors), every record and output as the model gives | | `test-top-rand-long` | e032b15 |
| port and register rules of the Interface chapter | 16 of 16 probes on the KS and on the KSR build with `TOP_SEED` 1 | as specified | `test-top-probe` | e032b15 |
| use case 2, sustained KS at N = 2^13, l = 23, dnum = 3, K = 8, 300-cycle memory | 71,072 / 71,183 / 71,146 cycles per job and 93.88 / 93.75 / 93.69 % NTT utilization by NTT_BUSY on `TOP_SEED` 1 / 2 / 3, 24 of 24 bit-exact on each | at most 80,000 cycles, at least 85 % | `test-top-perf` | e032b15 |
| use case 3, random commits under traffic on four queues | 200 jobs bit-exact under their generations; a slot change adds 8 and 6 idle datapath cycles | at most 1,500 | `test-top-uc3` | e243af0 |
| use cases 4 and 5, aborts and AXI errors | 9 of 9 as specified, other queues and next jobs bit-exact | | `test-top-uc45` | e243af0 |
| abort of a parameter load in its image read, five abort points at 200 cycles of latency and 25 % ARREADY | no image burst later than four cycles after BVALID of the ABORT write, the record's address 9 or 10 cycles after the last image beat, reload and job bit-exact in each round | no burst later than four cycles after BVALID, the record after the last image beat | `test` (`top_abort_load_read`) | this revision |
| commit racing a launch on the same slot | pass, `c_commit_race` hit | | `test-top-ks-plan` in `test` | b532a89 |
| largest rotation job, N = 2^16, l+1 = 48, K = 12, R = 1 | bit-exact, 2,903,999 cycles | runs | `test-top-rot-long` | fb7e329 |
| largest rotation job, R = 8 | bit-exact, ROTS_DONE 8, 23,073,744 cycles from launch to record | | `test-top-rot-n16-r8 ROT_THREADS=3` | e032b15 |
| directed tests of the design review findings on the 4 MiB KSR build | 5 of 5 pass | | `test-top-review` | fb7e329 |
| rotation error and abort tests with c0 resident, one abort with the key traffic two passes ahead | 7 of 7 bit-exact on each of `TOP_SEED` 1, 2 and 3 | | `test-top-resident` | fb7e329 |
| use case 6, eight hoisted rotations against eight separate KS jobs, 300-cycle memory | 54.5 % on `TOP_SEED` 1 and 2 (316,673 against 581,580 cycles, and 316,972 against 581,655), bit-exact | at most 55 % | `test-top-uc6` | fb7e329 |
| use case 6 with functional unit models | 267,550 cycles, 49.2 % | at most 55 % | `test-seq-perf` | e032b15 |
| NTT butterfly utilization, back-to-back limbs, N = 2^12 / 2^13 | 100.0 / 96.3 % | | `test-ntt-long` | e032b15 |
| DMA read rate per port at 500 cycles of latency, random backpressure | 0.980 to 0.981 beats per cycle | at least 0.95 | `test-dma` | b532a89 |
| DMA write rate at 500 cycles of latency, 60 % scratchpad grants | 0.978 beats per cycle | | `test-dma` | b532a89 |
| key expansion rate, 24 lanes busy | 167.91 bytes per cycle | 168 | `test-kexp` | b532a89 |
| automorphism, cycles per line back to back | 1.007 to 1.014 | | `test-auto` | b532a89 |
| parameter load, N = 2^12 with 5 primes / full N = 2^16 image | 978 / 6,997 cycles | | `test-param` | b532a89 |
| line and branch coverage per unit over `make test` | at least 99.4 % of lines (gb_seq) and 98.4 % of branches (gb_param) in every unit | 90 % | `test COVERAGE=1`, `coverage COV_REUSE=1` | 8b7f217 |
| test plan cover points hit by `make test` | 102 of 102 | every point | `test COVERAGE=1`, `coverage COV_REUSE=1` | 8b7f217 |
| proofs of gb_param, gb_cmd and gb_spad | 7 of 7 pass, unbounded (k-induction at depth 1 and 4, PDR) and the bounded decode and reach tasks | | `formal` | 8b7f217 |
| mutants | 40 rows: 37 killed, M07, M16 and M27 proved equivalent, none waived | at most two waived | `mutants` | 8b7f217 |
| synthesis of the full-size KSR `gb_top`, 64 MiB scratchpad, worst setup slack at the slow corner | +209.5 ps, 29,526,778 cells, 11,609 RAM macros | no negative slack at 2,778 ps | `synth` | de1c067 |
| synthesis of each unit and block | every one positive, the least +80.7 ps (304-row bank group) | no negative slack | `synth-UNIT`, `model-UNIT`, and `synth-spad_bank_group SYN_SPAD_ROWS=304` for the least | de1c067, except gb_ntt_sched and gb_ntt_lead (1b2b863) and the 304-row bank group (624e141) |
| layout: unrouted nets, router DRC, setup and hold at both corners | none in the 23 forms signed off on the present RTL, the least setup slack +48.9 ps | every net routed, no violation, no negative slack | `pnr-UNIT` | gb_modmul on an earlier revision, the others 8c177e6 to ca0f148 |
| unit tests on the gb_modmul and gb_cmd netlists, reset from unknown state | 24 of 24 cases and 10,682 of 10,682 checks pass, every control output known after reset | every control output known after reset | `gate-modmul`, `gate-cmd` | 80fde5a |
| KSR top level with the gb_cmd, gb_seq and gb_param netlists | `top_ks`, `top_rot`, `top_mem_error` and `top_abort` bit-exact, every control output known after reset | one top-level test passes, every control output known after reset | `gate-top-sim`, `gate-top-reset` | e243af0 (gb_cmd and gb_seq synthesized on 53c7069, the same RTL) |
| CI in a fresh clone with an empty HOME | 22 minutes on eight cores, 452 passed, 0 failed (8b7f217), and 74 minutes on two cores with one test worker, 450 passed (`taskset -c 0,1`, b532a89, long runs on the other six cores) | about half an hour on eight cores, well inside 120 minutes on two | `.ci/run` | 8b7f217, b532a89 |

Outside CI, `make synth` ran whole on de1c067, `make pnr` has signed off 23
of its 30 forms on the present RTL, and every long target above ran on
de1c067 or the revision in its row.

## Known issues

Each line is one open item and its reason. A failing test is also listed in
`dv/known_failures.txt`, which the test and mutant runners read so that it is
reported without failing CI. No test is known to fail, and that file lists
none.

- Key expansion runs at 167.91 bytes per cycle against 168, because a lane is offered one cycle after it goes idle and loses a round when two lanes finish in the same cycle. `test-kexp` accepts this with a stated tolerance.
- `make pnr` has not run whole. 23 of its 30 forms are signed off on the present RTL (Implementation chapter, Layout). Not signed off: gb_param_store (below); the new form of gb_bconv, not run for lack of machine time; gb_spad_bank_group (14 coefficients per bank), not run; gb_bconv_mac_group, gb_kmac_group and gb_mdown_group, which need 15 to 18 GB each and were not run; and gb_auto_lanes, not run.
- gb_param_store (`SLOTS` = 1) has no layout after three attempts, because the write-data pins of its RAM macros, fed from its input ports, miss hold by 298 ps before repair. The cause is the skew of the flow's separate macro clock tree: detailed placement moves its clock buffers up to 99 µm from their macros, which sit in blocks without standard-cell rows, so the macro clock pins see the edge 200 to 551 ps after it against 232 to 246 ps for the registers (`pnr-cts-param_store`). With 8 µm between macro rows the worst hold before repair is -178 ps, and repair then needs 12,442 buffers that do not place (Implementation chapter, Macro clock skew).
- gb_kexp, gb_kmac, gb_mdown, gb_ntt, gb_param, gb_seq, gb_spad and gb_twid have no layout form of their own logic, and 15 modules, these parents and the modules that only they instantiate, are in no layout form (Implementation chapter, Layout forms of each module). The Implementation chapter (Too large to route here) gives what form each would need. gb_top has no logic of its own.
- The paths that leave gb_seq_ctx and return through gb_seq (`alloc_lines` to `alloc_base`, `alloc_req` to `alloc_grant`) are timed in its layout only through port budgets taken from ideal-wire figures, and whole only by `synth-seq` with ideal wires, because a block layout cuts them at its ports.
- The layout forms of gb_seq_ctx, gb_bconv_mac_group, gb_kmac_group and gb_mdown_group are above the 35,000 cells that each run is kept under (36,718 to 43,468 cells), because no smaller form keeps them whole.
- Synthesis timing uses ideal wires and clock, and unit pairs outside the 1,000 worst endpoints of `gb_top` are known only to have more than +333.9 ps, because `make synth` reports no more.
- gb_ntt_sched, gb_ntt_lead and the 304-row gb_spad_bank_group were not synthesized again on the present RTL, because their RTL has changed since their runs only in formatting.
- The long targets of Measured results and `synth-seq` were not run again after the changes of gb_seq_ctx's region plan, except `test-top-uc3` and `test-top-uc45`, which ran on this revision, and `test-top-resident`, `test-top-uc6` (seeds 1 and 2), `test-top-review` and the full-scratchpad parts of `test-top-rot-long`, which ran on fb7e329, after 51e905b but before c422b7f. `make test` runs the region-plan tests on this revision, among them `top_rot_plan_wait` for a job that waits behind another.
- Some checks of the Design review, Verification and Implementation chapters have no run on this revision, each for the reason its chapter gives: the footprint check of DR-3, the idle cycles of DR-11, the soak seeds of F-2, the bound checkers at gate level, and `test-top-uc6` beyond seeds 1 and 2.
- The netlist of the whole `gb_top` is not simulated, because it is too large. The release netlist check runs on gb_cmd, gb_seq and gb_param only.
- RREADY is probed only in part, because the read line buffer cannot be seen at the ports. The probe of a cause set in the cycle of its W1C write times both cycles from `irq`, because neither can be seen at the ports.
- The F-4 case (a gb_bconv SETUP offer waiting while the other context frees its bank) is reached by one directed test, `top_cov_bank_release` of `make test`, whose abort delays are set for the present ModUp timing with a fixed 24-cycle memory, so a timing change can leave its cover point `c_bconv_bank_freed` unhit, and `make coverage` then fails.
- `.ci/run` runs two test workers on two cores since 181615e, and that form has not been timed on two cores, because the two-core time (74 minutes) was measured on b532a89 with one worker.
- Legality checks do not test primality, so a composite q that passes the table and root checks is accepted.
- The bound checkers gb_dma_chk and gb_auto_chk take the buffer counters and line widths of the full-size units, so the reduced forms of gb_dma and gb_auto are not simulated with the checkers bound. `test-dma` with 16-word buffers passes without them.
- The SDC times every port against the clock pin of the first register of the netlist, so an RTL change can make an early or a late clock sink the reference and move a form's port hold or setup slack. On the present RTL gb_dma_ct's reference became one of its earliest sinks, and its read data registers needed a larger hold buffer budget (Implementation chapter, Layout).
- `make equiv-UNIT` does not check that a module named in `EQUIV_BLACKBOX` is the same on both sides. Each proof of the Implementation chapter names only unchanged modules or modules proven on their own.

## Repository layout

| folder | contents |
| --- | --- |
| `rtl/` | `include/gb_defs.vh`, `common/` (multiplier, FIFO, RAM wrappers), `units/`, `sva/` (bound checkers), `gb_top.v`, file lists |
| `dv/` | `model/` (C++ reference model), `py/` (generator and CRT checks), `top/` (top-level harness), `unit/` (unit testbenches), `gate/` (gate-level checks), `formal/`, `mutants/`, `coverage/`, `scripts/`, `tests/cases/` |
| `doc/` | the user guide: Interface, Arithmetic, Microarchitecture, one chapter per unit, Verification with the test plan, Implementation, and Design review |
| `syn/` | synthesis and layout configuration for the OpenROAD flow |
| `sw/` | C register header `gb_regs.h` |
