# Quinebaug-LDPC

Quinebaug-LDPC is a shared quasi-cyclic LDPC decode engine for an SSD
controller. It decodes 4 KiB codewords (36,864 bits, rate 8/9, Z = 256) by
offset min-sum flooding, from a hard read or up to three soft reads. Four
contexts share one pipeline that issues four circulants per cycle, so one pass
of the default code takes 144 cycles at 450 MHz on ASAP7. Sixteen descriptor
queues are served by deficit-weighted fair share charged in decoder slots,
with a latency class that has a reserved context and a token bucket. A C++
reference model matches the RTL bit for bit.

This tree is release 1.0, with the final fair-share scheduler. It holds every
feature of the requirements, and every target was measured on its RTL except
those of the full-size synthesis, which has not run to its end on it. The
layouts of qld_cnu and qld_ctxmem have not finished detailed route. These,
the targets it misses and every other open item are listed in
doc/known_issues.rst.

## Block Diagram

```
 APB4 ------> qld_intake ---queue heads---> qld_sched ---pass start---> qld_seq
 descriptors  registers, queues,            qld_admit, qld_share        code tables,
              LLR and code tables           contexts, picks, bank S     slot issue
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
  iteration cap and a stall stop.
- Two code slots, each holding a code of up to 20 block rows (at most
  MAX_ROWS), 160 block columns, 704 circulants and 296 issue slots. A column of
  weight w issues in ceil(w / 4) slots.
- Hard and soft reads (SOFT1 to SOFT3), merged in the channel memory at one
  beat per cycle and mapped through a per-job copy of one of eight LLR tables.
- Sense beats checked against their load tag, generation, plane and beat
  index, with stray beats counted and malformed or silent loads ended ABORTED.
- Sixteen queues of eight descriptors with per-queue order, a full vector on
  the descriptor port, descriptor checks and queue abort that frees only that
  queue's contexts.
- Deficit-weighted fair share charged per issued slot and credited per issued
  slot to every backlogged queue by weight, with deficits held within
  programmable limits, a grace time for queues that empty between jobs, and
  forfeited and forgiven counters.
- Admission in entitled, displaced and key tiers, and held passes that let a
  queue catch up the passes it lost at a job change.
- A latency class with a reserved context (SCHED_CTRL, set at reset), a token
  bucket that a latency job may run into debt so it keeps priority to its end,
  and chasing of latency hard loads.
- Tagged 256-bit AXI4-Stream input and output in segments of up to 16 beats,
  with latency packets first at segment boundaries.
- An APB4 register file with code-slot in-use protection, error status,
  interrupt, performance counters and a C register header (sw/qld_regs.h).

## Ports

The ports of qld_top are listed below. doc/interface.rst gives every field,
register and rule.

| Port | Dir | Width or type | Function |
|---|---|---|---|
| clk_i | in | 1 | Clock |
| rst_ni | in | 1 | Asynchronous reset, active low. rst_ni may fall at any time and must rise synchronously to clk_i, with the input timing of a data input |
| psel_i, penable_i, pwrite_i | in | 1 each | APB4 control |
| paddr_i | in | 16 | APB4 byte address |
| pwdata_i | in | 32 | APB4 write data |
| pstrb_i | in | 4 | APB4 byte strobes |
| pprot_i | in | 3 | APB4 protection (ignored) |
| pready_o, pslverr_o | out | 1 each | APB4 ready and error |
| prdata_o | out | 32 | APB4 read data |
| desc_valid_i, desc_ready_o | in, out | 1 each | Descriptor handshake |
| desc_i | in | desc_t (35) | Job descriptor |
| desc_full_o | out | NUM_QUEUES | Queue full vector |
| sreq_valid_o, sreq_ready_i | out, in | 1 each | Sense request handshake |
| sreq_o | out | sense_req_t (38) | Sense request |
| s_axis_tvalid_i, s_axis_tready_o, s_axis_tlast_i | in, out, in | 1 each | Sense stream handshake and segment end |
| s_axis_tdata_i | in | 256 | Sense bits |
| s_axis_tuser_i | in | sense_user_t (33) | Beat tag |
| m_axis_tvalid_o, m_axis_tready_i, m_axis_tlast_o | out, in, out | 1 each | Output stream handshake and segment end |
| m_axis_tdata_o | out | 256 | Decoded bits or status record |
| m_axis_tuser_o | out | out_user_t (29) | Beat tag |
| irq_o | out | 1 | Interrupt |

## Build Parameters

qld_top takes the parameters below. Software reads all but FLOP_BITS from the
BUILD register.

| Parameter | Default | Range | Sets |
|---|---|---|---|
| Z | 256 | 16, 64, 128, 256 | Circulant size |
| NUM_CTX | 4 | 2 to 8 | Contexts |
| MSG_W | 5 | 4 to 6 | Message width in bits |
| NUM_QUEUES | 16 | 4 to 16 | Descriptor queues |
| MAX_ROWS | 20 | multiple of 4, at most 20 | Block rows of a code and of the working banks |
| FLOP_BITS | 4,096 | at most 4,096 | Largest RAM array kept in flops by synthesis. A larger array of at least 32 words maps to macros, and so does every array over 4,096 bits |

The parameter sets that are built and tested are named in dv/builds.mk and
listed below. make lint checks every one of them.

| Build | Z | NUM_CTX | MSG_W | NUM_QUEUES | MAX_ROWS | Used by |
|---|---|---|---|---|---|---|
| default | 256 | 4 | 5 | 16 | 20 | CI tests, make synth, the make target-* runs |
| z128 | 128 | 8 | 6 | 16 | 20 | CI tests |
| z64 | 64 | 2 | 4 | 4 | 20 | CI tests, make elab |
| z64c3 | 64 | 3 | 5 | 7 | 20 | CI tests, make target-share-binary-c3 |
| z64c4 | 64 | 4 | 5 | 16 | 20 | CI tests |
| layout | 16 | 2 | 5 | 4 | 8 | CI test, make elab, make synth-layout, make pnr, make gls |
| layout_rows4 | 16 | 2 | 5 | 4 | 4 | CI test, make pnr-cnu |

## Layout

The repository holds the folders below.

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, file list rtl/qld.f |
| model/ | C++ reference model and the qld_ref tool |
| ref/ | Floating-point sum-product decoder (spa.py) for make fer |
| codes/ | Code tables (.qct), generators (.gen) and their search script |
| dv/ | Harness, unit testbenches, formal proofs, coverage, mutants, test lists, build parameter sets |
| doc/ | Interface, microarchitecture, verification, synthesis, FER, fair-share model, mutants, review and known issues |
| syn/ | Elaboration script, synthesis and layout set-up, gate-level testbench |
| sw/ | Register header qld_regs.h |
| .ci/ | The CI entry point, run |

## Running

The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with
yices, eqy, g++, GNU make and Python 3, with ccache to share compiled objects
between the harness builds and the mutant copies. make elab reads the fakeram
libraries of the ASAP7 platform in the OpenROAD flow at FLOW_HOME, and the
synthesis and layout targets run that flow. make fer also needs NumPy, make
coverage Debian's lcov, and make gls Icarus Verilog. codes/regen.sh needs
galois and NumPy. The CI test commands are

```
make -j8 --output-sync=target lint elab
make test JOBS=8
make -k -j4 mutants-ci JOBS=8
make mutants-counts
make -k -j8 formal-ci
```

.ci/run sets the job counts from the number of cores. These targets run
outside CI because of their length:

| Target | Run |
|---|---|
| make target-util, target-share, target-latency | The requirements' targets at the default build (target-share-binary-c3 at z64c3). Each fair-share scenario runs TARGET_SEEDS frame seeds (four unless set), TARGET_JOBS at a time. A rule fails on a functional error and on a miss beyond the figure that dv/tests/known_misses.txt lists for it |
| make elab-default | The elaboration check of make elab at the default build |
| make coverage | Line and branch coverage per unit and the functional cover points |
| make cover-admit | Line and branch coverage of qld_admit from its own testbench alone |
| make formal | Every proof and cover task, the bounded qld_sched proof included, and the broken copies |
| make mutants | Every row of the mutant table |
| make mutants-record | The equivalence proofs of the mutant table, written to dv/mutants/proofs.tsv. make mutants-ci proves again only a row whose record no longer matches the tree |
| make fer | FER of the model against the sum-product decoder |
| make share-model | The pass-level model of the fair-share rules over every share scenario (doc/share_model.rst) |
| make synth, make synth-layout, make synth-UNIT | Synthesis and timing before placement, of qld_top at the default and layout builds and of one unit at the default build. SYN_HIER=1 keeps the module hierarchy through synthesis, and SYN_ABC_AREA=1 maps with the flow's area script |
| make pnr, make pnr-UNIT | Unit layouts at the layout build (qld_cnu at layout_rows4), every unit and then make gls, or one unit |
| make gls, make gls-top | The make synth-layout netlist in Icarus, reset from X and a top-level test against the model |

`make sim` builds the harness at the default parameters as obj/qld_sim, and
`make model` builds model/qld_ref. Examples:

```
./obj/qld_sim --code r889.qct --sense hard --rber 4e-3 --queues 16 --weights 8,8,4,4,1x12 --frames 400 --seed 7
./model/qld_ref fer --code r889.qct --sense hard --rber 3e-3:6e-3 --points 4 --frames 2000
```

## Measured Results

Each figure below names the make target that measured it. Targets are the
requirements' figures. Every make target-* of the table was run on the present
RTL, each fair-share scenario of the default build on 32 frame seeds
(TARGET_SEEDS=32) and each fair-share CI test of the Z = 64 builds on 64 seeds.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Team's run, 400 hard frames at RBER 4e-3, reserve cleared | 400 CORRECTED on each of 32 seeds, all bit-exact with the model, 552,099 to 565,199 cycles | bit-exact | make target-share-team TARGET_SEEDS=32 |
| Issue rate, two or more contexts occupied | 95.4% to 100%, and at least 91.8% in every window of every share scenario (93.5% outside the closed loop) | at least 90% | make target-util (one seed each), target-share TARGET_SEEDS=32 |
| Issue rate, one context decoding alone | 91.7%, lower over a pause of the sense stream while a chase is abandoned (known issue 4) | 144 of 158 cycles, 91.1% (budget) | make target-util-one (one seed) |
| Latency-class hard job beside capped 60-iteration hard or soft bulk jobs | 1,698 cycles at 8 iterations, worst of 50 jobs in each | 1,840 | make target-latency-hard, target-latency-soft (one seed each) |
| The same with BUCKET_DEPTH of one pass | 1,698 cycles at 8 iterations, worst of 50 jobs in each | 1,840 | make target-latency-hard-shallow, target-latency-soft-shallow (one seed each) |
| Latency job admitted while a bank-S restore runs | 1,692 cycles at 8 iterations, worst of 36 jobs | 1,840 | make target-latency-restore (one seed) |
| Latency job after the reserve is set again | 1,687 cycles at 8 iterations, worst of 6 jobs | 1,840 | make target-latency-toggle (one seed) |
| Latency jobs in one stream, each accepted from 16 cycles before to 160 cycles after the status beat of the one before | 756 cycles at 2 iterations, worst of 354 jobs | 880 | make target-latency-loop (one seed) |
| Fair share, 3:1 and 1:1 | worst 9.3% and 3.9% off | within 10% | make target-share-two, target-share-even TARGET_SEEDS=32 |
| Fair share, every other asserted scenario: 4:2:1:1 and 8:4:2:1 on two, three and four bulk contexts, the team's weights with queues that drain and kept backlogged, the closed loop at 3:1 and bulk queues beside a latency stream | met on every seed in top-share-four-open and missed on some or all seeds in the others, each queue's worst error in section 2 of doc/known_issues.rst | within 10% | make target-share TARGET_SEEDS=32, top-share-NAME SEED=n (64 seeds) |
| Backlogged latency queue beside 4:2:1 bulk queues, BUCKET_RATE 32 | latency slots at most 5,288 a window against the bucket's allowance of 5,812 at BUCKET_DEPTH 288, and 5,328 against 5,668 at BUCKET_DEPTH 144 | allowance | make target-share-latency-stream, target-share-latency-shallow TARGET_SEEDS=32 |
| Share scenarios reported only: 8:4:2:1 on two bulk contexts, weights 4,4,4,4 and twelve of 1, a 120-slot code, soft jobs at cap 60, class changes | every job completes, worst figures in section 2 of doc/known_issues.rst. make target-share-class-change misses its latency-slot allowance on one seed and top-share-class-change fails a bucket-level check on two seeds (known issues 32 and 33) | reported | make target-share-binary-c3, target-share-team-flat, target-share-short, target-share-soft, target-share-class-change TARGET_SEEDS=32 |
| Fair-share model, every share scenario | predicted figures in doc/share_model.rst, section 6, and their verdicts beside the RTL's in section 7 | - | make share-model |
| RBER at FER 1e-2, soft3, model against sum-product | 1.794e-2 against 1.937e-2 (ratio 0.926) | within 8% | make fer |
| Formal proofs at small sizes | qld_queues, qld_out, qld_ctxmem and qld_share (credit with limits, grace and forgiven debt) proved by k-induction, qld_sched bounded at 24 cycles (123 s on the present RTL), the carry-save credit totals bounded at 7 cycles, every cover reached and every broken copy caught | every task decided | make formal, make formal-ci (doc/verification.rst, section 5) |
| Code coverage per unit, CI test list | 100% of lines and of branches in every unit, with 6 excluded ranges and lines, each with its reason, and every functional cover point hit, on the present RTL | 90% of lines and of branches in every unit | make coverage (doc/verification.rst, section 6) |
| Mutants, 31 one-line RTL faults (30 drawn and one that came back on its moved line) | 22 killed, 9 proved equivalent by eqy, none waived or surviving | every row killed or proved equivalent, at most two waived | make mutants-ci, make mutants-counts (doc/mutants.rst) |
| CI run on a fresh clone | passed on a fresh clone of commit 8b1d4b7 with an empty HOME and an empty compiler cache, pinned to two cores of a shared machine, in 1,248 s: make lint elab 32 s, make test 819 s (87 tests passed, 5 known failures), make mutants-ci 352 s (22 rows killed, 9 proofs from the record, all 31 rows counted by make mutants-counts), make formal-ci 45 s | under an hour on two cores, and the requirements' aim of half an hour | bash .ci/run (doc/verification.rst, section 6.4) |
| Full-size synthesis at 450 MHz, before placement, tree before the scheduler rework | 3,087,145 cells, 376,703 flops, 374 macros, worst WC setup slack +455.8 ps. Four runs on the present RTL ended in ABC, the last when ABC ran out of memory on qld_cnu (known issue 13) | no negative slack | make synth (doc/synthesis.rst, section 3.1) |
| qld_sched alone at the default build, before placement | 73,063 cells, 8,374 flops, worst WC setup slack +37.2 ps (pass_result_i to at_cap_q). A run on an earlier tree of the bounded admission order missed by 76.9 ps on the same paths (known issue 31) | no negative slack | make synth-sched (doc/synthesis.rst, section 3.5) |
| RAM per context, tree before the scheduler rework | 472,064 logical bits, 720,896 in macros | about 455 Kbit | make synth |
| Layout build synthesis at 450 MHz, before placement | 190,407 cells, 30,646 flops, 60 macros, worst WC setup slack +461.0 ps | no negative slack | make synth-layout |
| Gate-level top-level test, layout build netlist in Icarus | seven hard and soft jobs equal to the model in every output beat and status field, 964 cycles, every control output known | one top-level test passes | make gls-top |
| Gate-level reset from X, layout build netlist in Icarus | every control output known for 2,000 cycles | every control output known | make gls |
| Unit layouts at the layout build | qld_sched (+110.2 ps setup at WC, +26.2 ps hold at BC), qld_vnu (+418.2 ps, +28.4 ps), qld_seq (+360.1 ps, +28.3 ps, with its code tables in 18 fakeram7_128x64) and qld_intake (+255.5 ps, +37.5 ps) pass on the present RTL, as do qld_perm, qld_out and qld_llrmap, whose RTL has not changed since their runs. On the present RTL qld_ctxmem reached detailed route (430 violations left after its second pass) and qld_cnu at MAX_ROWS 4 global route (+288.0 ps setup), each stopped for memory after three attempts (missed, known issue 19) | every net routed, no router DRC violation, no negative slack at WC and BC | make pnr-UNIT (doc/synthesis.rst, section 3.3) |

make pnr lays out the block unit by unit at the layout build (Z = 16, two
contexts, MAX_ROWS = 8), because the whole block is about 190,000 cells at
that size (make synth-layout). qld_cnu alone is 72,424 cells at MAX_ROWS 8,
too large to route in the memory of the layout machine, so it is laid out at
build layout_rows4 (MAX_ROWS 4, 44,874 cells, both from the synthesis step of
make pnr-cnu). doc/synthesis.rst says which tree each figure ran on.
