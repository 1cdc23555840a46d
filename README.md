# Nocera-TSN

Nocera-TSN is an eight-port 25GbE time-sensitive bridge for 5G fronthaul, delivered as synthesizable SystemVerilog with a transaction-level C++ reference model and a C++ harness. It runs on one 390.625 MHz clock and stores every frame in a 2 MiB shared buffer before forwarding it.

```
 25GMII rx x8 ─> port MACs ─> ingress channels (parser, request queue) ─> classification pipeline
                     │                                                       │  verdict, admission
                     └──────> shared buffer (4 banks, cell writers, free lists) <──┘
                                   │ bank reads, frees, credits                │ enqueue
 25GMII tx x8 <─ port MACs <─ egress (queues, schedulers, readers, editors) <───┘
 host AXI4-Stream <──> host port (internal port 8)        AXI4-Lite ──> registers, statistics
```

## Features

See doc/known_issues.rst for what is not built yet.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, registers and behaviour seen from outside |
| doc/microarchitecture.rst | units and the interfaces between them |
| doc/verification.rst | test plan |
| doc/design_review.rst | review cases and the tests that cover them |
| doc/known_issues.rst | features not built, missed targets, failing tests |
| include/nt_regs.h | register header for software |

## Build and test

The test command is:

```
make lint test elab mutants
```

`.ci/run` installs the packages it needs and runs that command. Which tool runs each step, and the tool versions, are in tools/README.rst.
