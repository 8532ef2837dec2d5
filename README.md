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
  offset and v2c limit per code slot, early stop on a zero syndrome and a
  per-job iteration cap.
- Two code slots of up to 20 block rows, 160 block columns and 704 circulants,
  loaded over APB as compiled slot tables.
- NUM_CTX contexts (2 to 8) with their own channel, sign, save and
  hard-decision RAMs, sharing one pipeline through working banks F, B and S.
- Sixteen queues of eight descriptors with per-queue order, a per-queue full
  vector on the descriptor port, and a reserved context for the latency class.
- Tagged 256-bit AXI4-Stream input and output in segments of up to 16 beats.

Soft sensing, the stall stop, fair share, the token bucket, chasing, queue
abort and input error handling are not built yet (doc/known_issues.rst).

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

The tools are Verilator 5, slang, Yosys with read_slang, g++ and GNU make. The
CI test command is

```
make lint elab test
```

`make sim` builds the harness at the default parameters as obj/qld_sim, and
`make model` builds model/qld_ref. Examples:

```
./obj/qld_sim --code r889.qct --sense hard --rber 4e-3 --queues 16 --weights 8,8,4,4,1x12 --frames 400 --seed 7
./model/qld_ref fer --code r889.qct --sense hard --rber 3e-3:6e-3 --points 4 --frames 2000
```

## Measured Results

The figures below were measured by the named make targets or commands.

| Figure | Result | Measured by |
|---|---|---|
| Team's run, 400 hard frames at RBER 4e-3 | 400 CORRECTED, every frame bit-exact against the model, 536,237 cycles | ./obj/qld_sim command above |
