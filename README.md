# Quinebaug-LDPC

Quinebaug-LDPC is a shared quasi-cyclic LDPC decode engine for an SSD
controller. It decodes 4 KiB codewords (36,864 bits, rate 8/9, Z = 256) by
offset min-sum flooding. Four contexts share one pipeline that issues four
circulants per cycle, so one pass of the default code takes 144 cycles. Sixteen
descriptor queues feed the contexts, and a C++ reference model matches the RTL
bit for bit.

## Block Diagram

```
 APB4 ------> qld_intake ---queue heads---> qld_sched ---pass start---> qld_seq
 descriptors  registers, queues,            contexts, picks,            code tables,
              LLR and code tables           bank S ownership            slot issue
 sense requests <-------------------------------+                          | slots
 AXIS in ---> qld_llrmap ---LLR words---> qld_ctxmem x NUM_CTX <------------+
                                          chan, sign, save, hd RAMs
                                              |                |
   qld_cnu c2v -> qld_perm inverse -> qld_vnu -> qld_perm forward -> qld_cnu accumulate
   (bank F)                           (posterior, hard decisions)    (bank B, syndromes)
                                                               |
                                          qld_out <--- hd RAM -+---> AXIS out
```

## Features

- Offset min-sum flooding with 5-bit messages (4 to 6 by parameter), programmable
  offset and v2c limit per code slot, early stop on a zero syndrome, a per-job
  iteration cap and a stall stop (STALL_PASSES).
- Two code slots, each holding any code of up to 20 block rows, 160 block
  columns and 704 circulants. Every lane reads and writes any block row, a
  column of weight w issues in ceil(w / 4) slots, and a per-code hold of 0 to
  4 cycles gives a split column its whole posterior.
- NUM_CTX contexts (2 to 8) with their own channel, sign, save and
  hard-decision RAMs, sharing one pipeline through working banks F, B and S.
- Hard and soft reads (SOFT1 to SOFT3), with soft planes merged in the channel
  memory at one beat per cycle and mapped through a per-job copy of one of
  eight LLR tables.
- Every sense beat checked against its load tag, generation, plane and beat
  index. Stray and stale beats are dropped and counted, a malformed load ends
  ABORTED with reason INPUT once its beats are absorbed, and a silent one
  with reason TIMEOUT.
- Sixteen queues of eight descriptors with per-queue order, a per-queue full
  vector on the descriptor port, descriptor checks, queue abort that frees
  only that queue's contexts, and a reserved context for the latency class.
- Tagged 256-bit AXI4-Stream input and output in segments of up to 16 beats,
  with latency-class packets first at segment boundaries.
- Deficit-weighted fair share charged per issued slot, a token bucket for the
  latency class, chasing of latency-class hard loads, and performance counters
  that measure issue rate, occupancy and per-queue charges at the ports.
- An APB4 register file with code-slot in-use protection, error status,
  interrupt and a C register header (sw/qld_regs.h).

Every open item is listed in doc/known_issues.rst.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, file list rtl/qld.f |
| model/ | C++ reference model and the qld_ref tool |
| codes/ | Code tables (.qct), generators (.gen) and their search script |
| dv/ | Harness, unit testbenches, test lists, build parameter sets |
| doc/ | Interface, microarchitecture, verification, review and known issues |
| syn/ | Elaboration script and the synthesis and layout set-up |
| sw/ | Register header qld_regs.h |

## Running

The tools are Verilator 5, slang, Yosys with read_slang, eqy, g++ and GNU
make, with ccache to share compiled objects between the harness builds and
the mutant copies. The CI test commands are

```
make lint elab test JOBS=8
make -k -j4 mutants-ci
```

.ci/run sets both job counts from the number of cores.

`make sim` builds the harness at the default parameters as obj/qld_sim, and
`make model` builds model/qld_ref. Examples:

```
./obj/qld_sim --code r889.qct --sense hard --rber 4e-3 --queues 16 --weights 8,8,4,4,1x12 --frames 400 --seed 7
./model/qld_ref fer --code r889.qct --sense hard --rber 3e-3:6e-3 --points 4 --frames 2000
```

## Measured Results

Each figure below names the command or make target that measured it. Targets
are the requirements' figures.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Team's run, 400 hard frames at RBER 4e-3 | 400 CORRECTED, all bit-exact with the model, 548,476 cycles | bit-exact | ./obj/qld_sim command above |
| Issue rate, two or more contexts occupied | 97.0% to 99.6% | at least 90% | make target-util, target-latency |
| Issue rate, one context decoding alone | 91.7% | 144 of 158 cycles, 91.1% (budget) | make target-util |
| Latency-class hard job beside capped 60-iteration hard bulk jobs | 1,589 cycles at 7 iterations | 1,680 | make target-latency (hard-bulk) |
| Latency-class hard job beside capped 60-iteration soft bulk jobs | 1,721 cycles at 8 iterations | 1,840 | make target-latency (soft-bulk) |
| Fair share, two queues at 3:1 | worst 7.4% off | within 10% | make target-share-two |
| Fair share, four queues at 4:2:1:1 and at 8:4:2:1 | worst 34.9% and 37.3% off | within 10% | make target-share-four, target-share-binary (missed) |
| Fair share, team's run | worst 193.9% off (weight-1 queue) | within 10% | make target-share-team (missed) |
| RBER at FER 1e-2, soft3, model against sum-product | 1.794e-2 against 1.937e-2 (ratio 0.926) | within 8% | make fer |
| Full-size synthesis at 450 MHz, before placement | 3,087,145 cells, 376,703 flops, 374 macros, worst WC setup slack +455.8 ps | no negative slack | make synth (doc/synthesis.rst) |
| RAM per context | 472,064 logical bits, 720,896 in macros | about 455 Kbit | make synth |
| Units alone at full size, at 450 MHz before placement | every unit but qld_cnu meets timing, worst WC setup slack +145.9 ps (qld_ctxmem) | no negative slack | make synth-UNIT (doc/synthesis.rst, section 3.5) |
| Layout build synthesis at 450 MHz, before placement | 181,453 cells, worst WC setup slack +469.7 ps | no negative slack | make synth-layout |
| Gate-level top-level test, layout build netlist in Icarus | seven hard and soft jobs equal to the model in every output beat and status field, every control output known | one top-level test passes | make gls-top |
| Gate-level reset from X, layout build netlist in Icarus | every control output known for 2,000 cycles | every control output known | make gls |
| Mutants, 30 one-line RTL faults | 21 killed, 7 proved equivalent, 2 waived, none surviving | every row killed or proved equivalent, at most two waived | make mutants-ci, run by bash .ci/run (waivers in doc/mutants.rst) |
| CI run on a fresh clone | 1,098 s in all, of which make mutants-ci took 529 s | about half an hour | bash .ci/run (doc/mutants.rst, section 3.3) |
| Unit layouts at the layout build, present RTL | qld_sched, qld_intake, qld_perm, qld_seq, qld_out and qld_llrmap pass, worst slack +86.9 ps setup and +0.5 ps hold. qld_cnu, qld_vnu and qld_ctxmem not run to the end (earlier tree only) | every net routed, no router DRC violation, no negative slack at WC and BC | make pnr-UNIT (doc/synthesis.rst) |

make pnr lays out the block unit by unit at the layout build (Z = 16, two
contexts, MAX_ROWS = 8), because the whole block is 181,453 cells at that
size. The full-size and layout-build synthesis, the gate-level tests and six
of the nine unit layouts ran on the present RTL. The other three unit layouts
ran on earlier trees or did not finish (doc/synthesis.rst and
doc/known_issues.rst).
