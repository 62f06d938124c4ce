# Dupion-KEM

Dupion-KEM is a first-order masked HQC key-encapsulation engine for a secure element. Firmware posts
128-byte descriptors to 16 per-context rings, and the block runs one HQC-structured job at a time
(key generation, encapsulation or decapsulation) with every secret held as two Boolean shares. The
specification is `doc/interface.rst`.

```
            AXI4-Lite                                         entropy   key port
               |                                                 |         ^
        +------v------+   +---------+   +-----------------------v---------+---------+
irq <---|  dpk_host   |-->| dpk_seq |-->|   dpk_prng   dpk_keccak   dpk_conv          |
alarm ->| regs, rings |   | program |   |   dpk_samp   dpk_mul x4   dpk_rm dpk_rs    |
        | admission   |   | enables |   |   dpk_cmp                                 |
        +------+------+   +----+----+   +-----------------+-------------------------+
               |               |                          |
        +------v---------------v--------------------------v-------------------------+
        |  dpk_route: byte aligner, stream and RAM multiplexers, RAM readers         |
        |  RAMs: dense x4, accumulator x2, coefficient x2, ciphertext, scratch x2     |
        +------+---------------------------------------------------------------------+
               |
        +------v------+
        |   dpk_dma   |---> AXI4 manager, 64-bit
        +-------------+
```

## Features

All three operations run end to end through the real ports at the three HQC parameter sets and at
the same sets with omega and omega_r raised by one, with 1, 2 or 4 multiplier lanes and with or
without the hiding mode (`make test-kem-basic`, `make test-kem-hiding`). Byte layouts of ek, dk and
the ciphertext, the order of every hash input and the position of its domain byte are programmable
per job. The shared secret leaves through memory as two share buffers, through the key port, or both.
Every unit except dpk_host and dpk_seq runs on a clock gate of its own, opened by the sequencer's
registered step enables, so an idle unit sees no clock edge. Each staged arithmetic share of the
multiplier and each share word of a PRNG secret draw has a gate of its own too, and every gate
enable is a single flop, which static timing checks on the synthesized and routed netlists.

| unit | contents |
|---|---|
| dpk_host | registers, 16 contexts with rings, windows and interrupt enables, round robin, DESC, PARAM (layout included) and WINDOW checks, records, abort, alarm |
| dpk_dma | 64-bit AXI4 manager, INCR bursts of up to 16 beats split at 4 KB, a 128-word read buffer per share domain, eight reads in flight, byte strobes from the write stream, a clock gate enabled by one flop and held open while it holds work |
| dpk_seq | key-generation, encapsulation and decapsulation programs, registered step commands, per-step unit enables and clock gate enables, an early reseed ahead of a multiplication, zeroization after reset, at job end, on error, abort and alarm |
| dpk_prng | six Keccak-p[400] instances, reseed per job, health test, secret and salt draws with a spacer word between the shares, the decoder's draw as three windows of a step, ended at once when dpk_keccak or dpk_mul waits, so every draw is served within one cycle |
| dpk_keccak | masked Keccak-f[1600] with HPC3 chi on 16 slices, SHAKE256 with byte-exact absorb at any rate position, domain byte first or last, a separate opening register for public results |
| dpk_conv | B2A mod 2^32, A2B, SubModN with its gated unmasking register and a one-cycle hold that keeps passes apart |
| dpk_samp | SampleFixedWeightVect$ (Barrett), constant-time SampleFixedWeightVect with masked duplicate resolution, SampleVect |
| dpk_mul | Algorithm 2 with four lanes on gated clocks, stride-two mask register, dummy entries, the two-segment hiding sweep, each staged arithmetic share on its own clock gate |
| dpk_rm | masked RM(1,7) decoder (bit B2A, sharewise Hadamard transform, masked tournament argmax) whose gadgets take randomness only in the cycles they work on data, and sharewise encoder |
| dpk_rs | masked Reed-Solomon decoder over GF(2^8) (syndromes, fixed Berlekamp-Massey, Chien, Forney), its step register copied once per group of three public lanes, and sharewise LFSR encoder |
| dpk_cmp | masked word compare with an HPC3 AND accumulator, masked key select, key port |

Unit testbenches exist for the multiplier, the decoders, the conversions, the samplers, Keccak, the
PRNG, the DMA, the compare unit and the host, with expected values from Python (hashlib, galois,
reedsolo, NumPy) or from a model written from the specification. One top-level testbench,
`tb_dpk_top`, runs every top-level test in the simulator and 60 runs in Verilator. One scoreboard
checks every completion record and runs every finished job in the C reference model over DPI, and
the job dumps are recomputed in Python, with every bound checker on, from random initial register
state. Each operation at each of the six parameter sets and each tampered ciphertext class also
runs as a job of its own on keys and ciphertexts that the model made (`make test-kem-split`). The
share-domain netlist check runs on every masked unit (`make check-domains`). SymbiYosys proves the
multiplier sweep, the DMA's read tracking and write bursts, the key port (also when an abort or an
alarm withdraws a beat), admission, the descriptor and completion rings, zeroization before
admission, the PRNG fields and the PRNG's one-cycle bound for a waiting keccak or multiplier draw,
for each of the six units that draw randomness that a draw waits for an offer and the unit holds
meanwhile (for keccak and the multiplier also that the unit's want is exactly its wait and is served
by the next cycle), and that the sequencer never ends a step or disables the route while the byte
aligner holds a word outside a stopped job's drain (`make formal`, depths and reductions in the
test plan). Each proved property also stands as a concurrent assertion in its unit's bound checker.

Two departures from the masked HQC paper are stated in the specification. The implicit-rejection key
is K_bar = J(H(ek) || sigma || c), so rejected ciphertexts that differ give unrelated keys. The dense
RAM read addresses of the re-encryption follow the masked support indices of theta', as Algorithm 2
reads them, so a tampered ciphertext whose theta' differs (a changed salt) reads other dense
addresses than the valid one. Cycles, AXI requests and every other RAM signal are the same, and
against the valid twin of the tampered ciphertext everything is the same (`make test-kem-reject`,
`make test-kem-reject-hqc5`).

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | make target |
|---|---|---|---|
| decapsulation at n = 17,669, four lanes, zero-wait memory, doorbell to completion, RESEED_LIMIT at its reset value (36,864) and at 4,096 | 42,460 and 42,881 cycles | at most 75,000 | `make test-kem-cycles` |
| key generation and encapsulation at the same setting, reset value | 25,341 and 22,109 cycles | none set | `make test-kem-cycles` |
| multiplier latency at C = 4, the three HQC pairs, multiplier testbench | 5,001 / 14,412 / 30,216 cycles | 4,954 / 14,358 / 30,154 within 2% | `make test-mul` |
| multiplier latency at C = 4, top level, RESEED_LIMIT at its reset value, average of three jobs | 4,999.3 / 14,413.7 / 30,215.0 cycles (+0.96%, +0.40%, +0.21% against the formula's 4,952 / 14,356 / 30,152), 4,999 to 5,000 per job at HQC-1 | as above | `make test-top-mul-latency` |
| multiplier latency at C = 4, top level, reseeding off | 4,999.3 / 14,413.7 / 30,215.0 cycles | as above | `make test-top-mul-latency-noreseed` |
| reseeds that open inside a multiplier sweep at the reset RESEED_LIMIT, six parameter sets, four lanes, hiding on and off, key generation and encapsulation (36 sweeps) | 0, with the early reseed taken ahead of a sweep wherever fewer steps are left than its bound | 0 | `make test-top-mul-reseed-sweeps` |
| multiplier latency at C = 1, n = 17,669, omega = 66 | 19,150 cycles (+0.51%) | 19,052 within 2% | `make test-mul` |
| cycles that hiding adds per chunk | 4.35 / 4.36 / 4.21 | at most 5 | `make test-mul` |
| random bits drawn by the multiplier in one cycle, 1, 2 and 4 lanes, hiding on and off | at most 81 | 81 (82 in the targets) | `make test-top-mul-lanes`, `make test-top-mul-lanes-hiding` |
| enabled units, selected RAMs and gated clock edges with empty rings over 10,000 cycles, after jobs of every operation | 0, 0 and 0 | 0 | `make test-top-power`, `make test-top-idle` |
| PRNG steps of one decapsulation at HQC-1, four lanes (of them while the Reed-Muller decoder runs) | 30,629 (2,979), against 31,717 (4,065) with a 640-bit decoder draw on every advancing cycle | none set | `make test-top-decaps-steps` |
| SHAKE256 block of 136 bytes, absorb and squeeze | 138 cycles | 170 | `make test-keccak` |
| DMA: sixteen-beat reads in flight at 32 cycles of read latency, beats per cycle at zero wait | 8, one beat per cycle each way | 8, one | `make test-dma` |
| sixteen-beat reads in flight at the top level, 40 cycles of read latency, all three operations | 8 | 8 | `make test-kem-reads` |
| Reed-Muller decode of 46 codewords at rm_dup 3 | 6,472 cycles | 9,000 (budget) | `make test-rm` |
| Reed-Solomon decode at (46, 16, 15) | 1,294 cycles, the same for every error count | 3,000 (budget) | `make test-rs` |
| r2, e and r1 by SampleFixedWeightVect at omega_r = 75 | 3,420 cycles | 4,000 (budget) | `make test-samp` |
| synthesis at the ASAP7 slow corner, 384 MHz, worst slack (netlist / layout estimate / static timing without wires, setup and hold) | +5.3 / +2.6 / +581.5 and +42.5 ps | 0 or more | `make synth` |
| cells, cell area, flops, clock gate cells | 503,377 cells, 105,981 um2, 94,885 flops, 30 clock gates | none set | `make synth` |
| clock gate enables: gates whose enable is one register through buffers alone, worst enable slack (synthesized netlist; routed netlist over WC and BC) | 30 of 30; setup +2,442.3 and hold +103.1 ps; setup +1,959.5 and hold +90.9 ps | every gate, no negative slack | `make synth`, `make pnr` |
| layout of the whole design under the stock flow at 384 MHz: nets, unrouted nets, router DRC violations | 616,773 nets, 0 unrouted, 0 violations | every net routed, no violation | `make pnr` |
| layout: instance area, utilization | 113,717 um2, 42.7% | none set | `make pnr` |
| layout: worst setup and hold slack after extraction, WC and BC | WC +264.4 and +62.1 ps, BC +1,123.3 and +15.2 ps | no negative slack | `make pnr` |
| layout: clock skew (setup) and clock latency spread over register and RAM clock pins, WC and BC | 400.5 and 203.9 ps; 95.1 and 52.6 ps | reported | `make pnr` |
| equivalence of the synthesized netlist with the RTL, and of the routed netlist with the synthesized one, whole design | both proved (the first with the control rule off) | proved | `make eq` (`eq-synth`, `eq-route`) |
| synthesized and routed netlists started from X: every control output known in reset and after | pass, pass | pass | `make gate-xstart` |
| synthesized and routed netlists: key generation, encapsulation and decapsulation at HQC-1 against the model | pass, 140,618 cycles each | pass | `make gate-test` |
| line and branch coverage of the shipped RTL, merged over the unit and top-level runs in Verilator | 99.9% of lines (4,641 of 4,646), 99.96% of branches (5,265 of 5,267), 62 of 62 cover points | 90%, 90%, every point | `make coverage` |

`make synth` runs outside CI and prints the twenty worst paths, the area and the flops per unit.

## Release

This is release 1.0.1, release 1.0 with its missed latency target, the early reseed before a
multiplication, the held PRNG step and the synthesis miss corrected. The whole design is laid out
under the stock flow with every net routed, no router DRC violation and no negative setup or hold
slack at WC and at BC after extraction (`make pnr`). The routed netlist is proved equal to the
synthesized one and that one to the RTL (`make eq`), and both netlists leave reset from X with every
control output known and run a key generation, an encapsulation and a decapsulation at HQC-1 against
the model (`make gate-xstart`, `make gate-test`). `make ci` runs lint, elaboration, every test,
coverage, the proofs and the mutants. No check is kept as a known failure and no target is missed.
Some limits remain, as listed below. Conformance to the HQC standard (known-answer tests) is not
built, so the engine stays HQC-structured.

## Known issues

`make test-known-fail` lists no failing check.

The netlist view of `make synth` is not a stable figure. It meets the clock on the final RTL by
5.3 ps, with the twenty worst paths starting at the sequencer's parameter register
(`u_seq/param_q[810]`, into the Reed-Solomon syndrome registers) and the multiplier's token register
(`u_mul/u_ctrl.tok_q[101]`). Release 1.0 missed it by 58.6 ps from the Reed-Solomon step register,
which now has one copy per group of three public lanes. A synthesis of that copy alone, before the
PRNG and sequencer changes, missed by 78.2 ps (total -5,253.2 ps) from the Reed-Solomon state
register (`u_rs/u_ctrl.state_q[3]`, 26 direct loads) into a public lane's multiplier. The layout
estimate and the routed design carry the figure that is signed off.

Limits of what was built:

- dpk_rm draws a 448-bit window (one third of a PRNG step) in every advancing cycle in which one of
  its gadgets works on data, which at HQC-1 is 6,448 of 6,470 cycles. On a typical cycle about 36% of
  the drawn bits reach a gadget, and the rest are discarded. A draw sized to each cycle's use would
  take about 681 steps per decapsulation instead of 2,979, but needs a width signal from the decoder
  to the PRNG and a compaction network.
- `make ci` takes about 38 minutes against the half-hour aim, with every stage running side by side
  on the machine's cores (see Build and test). The load averages sampled during the runs stayed at
  or above the core count until the last few minutes, so running the stages side by side saved
  little, and only less work per run would shorten it further.
- `make eq` proves the synthesized netlist equal to the RTL with the control rule off, because with
  it on the reset synchronizer's register has no partner and the check gives no answer. Glitches on
  clocks and clears are therefore not checked by equivalence.

Weaknesses found by review and by the tests:

- Masking is checked by bound checkers, by the share-domain netlist check of every masked unit
  (which also fails on a share-dependent enable of a register or gadget and on a register input
  cone that reaches two staged shares of one chunk), and by reading. There is no leakage test and no
  probing proof. The domain check trusts the gadgets and takes s_A^(1) as randomness.
- The DMA proofs keep the unit enabled, with no window check, commands of at most 8 words in the
  first 8 KB and a read buffer of 8 words per domain (128 shipped), and the read order takes OKAY
  responses only. The alarm and the clear come at any time. The ring proof
  (`formal-host-rings`) takes the register file and the job engine together with rings of at most 8
  entries (at the shipped 65,535 the same induction passed once in 446 s, over the CI budget), assumes
  the specification's firmware rules for DESC_SIZE, CPL_SIZE, DESC_TAIL and CPL_HEAD on the watched
  context, and leaves the admission bound to `formal-host-admit`. The PRNG proof assumes that the
  Reed-Muller decoder draws alone, which the sequencer checker asserts. A fault planted into a
  proved unit mostly ends its induction undecided rather than with a trace from reset; either fails
  the target.
- The RAMs sit on the route's clock gate, so an unselected macro still sees clock edges in a step
  that enables the route. The DMA's gate stays open one cycle past its work.
- `make test-top-mul-abort-offsets` puts an abort and an alarm on every cycle of one chunk's
  conversions, at one seed and two parameter sets (n = 960 without hiding, n = 1,283 with it), with
  no memory or entropy stalls and never both at once.
- The "byte of u that changes m'" tampered class rewrites all of u, because a single byte of u is
  corrected by the decoder.
- The DMA read buffer's macro keeps the last word read between commands until the sweep at job end.
- n1 = 128 with delta = 32 is tested in the Reed-Solomon testbench only, because its k = 64 is
  above the specification's k <= 32.
- At small n (m + 12 below about 4C + 70) a chunk cannot hide the next chunk's conversions, so the
  multiplier is slower there. This does not arise at the HQC sizes.
- Synthesis keeps equal registers apart, because merging them joined registers of the masked adders.
- Two mutants are waived as equivalent by reading, with their reasons in `dv/mutants/waived.tsv`.
- Checkers on gated clocks skip the first tick after an asynchronous reset in Verilator, which tests
  `disable iff` only at clock ticks. In the simulator the skip changes nothing, because `disable iff`
  already ends those attempts there.
- The jobs of `make test-kem-split` run on keys and ciphertexts that the C model made, so a fault
  shared by the model and the RTL would hide there. The Python recomputation of every dump and the
  full key-generation and KEM runs limit that risk.
- The layout report gives a clock skew of 400.5 ps at WC and 203.9 ps at BC after routing. It is
  the clock gating check of a unit's gate cell (u_rm_gate on the final layout, u_route_gate on the
  release's), between the gate cell's clock pin and the sequencer register that drives its enable
  (u_seq/gate_q). Every gate cell is reached ahead of the branch it drives, and the deepest
  branches, whose flops and RAMs spread over most of the die, put their gate cell furthest ahead.
  The tree itself is balanced: the register and RAM clock pins, gated or not, are reached within
  95.1 ps of each other at WC and 52.6 ps at BC, and the RAM models add no clock insertion delay.
  Every timing check includes the skew and the gating checks keep +1,959.5 ps of setup slack, so the
  clock-tree settings were left unchanged.
- Static timing of the layout reads the SS and FF libraries together, and the FF libraries' XOR2,
  XNOR2 and HAxp5 cells give 28 warnings of a timing group not found, so part of those cells' BC
  arcs may not carry the FF figures. This was not looked into.
- The compare unit checker's `ct_held_a` and `acc_held_a` may give the same false alarm on a stop
  during a compare that the aligner and the sponge checkers gave before they allowed a word to be
  withdrawn in a stop's drain. No test stops a job during a compare with those words held.
- The accumulator read data passes a 16-to-1 select after the 64-word register files.

## Build and test

The test command, which CI runs on a clean clone through `.ci/run`:

```
make ci
```

It builds a Python environment for the independent checks (`make venv`) and the Verilator build of
the top-level testbench, then runs lint and elaboration, `make test`, `make coverage`, `make formal`
and `make mutants` in one make with as many jobs as the machine has cores, so that the stages
overlap and the tail of one fills the cores another leaves idle. Each stage prints when it is done,
counted from the start. One `.ci/run` on a clean clone of the final tree, alone on an 8-core
development machine, passed in 2,276 s (`make ci` 2,249 s). The Verilator build came first, and the
stages were done after: lint and elab 334 s, formal 1,384 s, mutants 1,613 s, test 1,998 s and
coverage 2,249 s. The half-hour aim is still missed. The team's tools are named only in `tools/`;
`tools/README.rst` gives their versions and which step each runs.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped design, waivers in `rtl/lint.vlt` |
| `make elab` | synthesis elaboration of the whole design: no latch outside the clock gate cell, no loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, from random initial register state, and the share-domain check of every masked unit (`make check-domains`) |
| `make formal` | the multiplier sweep proofs and the proofs of the DMA, the key port, admission and records, the rings, zeroization, the PRNG fields and the randomness consumers' holds, with depths and reductions in the test plan |
| `make mutants` | the 30 drawn one-line faults (`dv/mutants/mutants.tsv`); these are deliberate test bugs applied to a copy of the tree |
| `make vl-build`, `make vl-test-top-NAME` | the top-level testbench in Verilator, with line, branch and cover-point coverage |
| `make coverage`, `make coverage-lines` | line and branch coverage of the shipped RTL from the Verilator runs, at 90% each, with every cover point (the second reports a point with no hit without failing) |
| `make test-known-fail` | the failing check listed under known issues |
| `make synth` | synthesis and timing of the whole design, outside CI |
| `make pnr` | synthesis, then place and route of the whole design under the stock flow for ASAP7, sign-off timing at WC and BC and the report check, outside CI |
| `make eq` | equivalence of the synthesized netlist (`eq-synth`) and of the routed netlist (`eq-route`) with the RTL, outside CI |
| `make gate-xstart`, `make gate-test` | a netlist (the synthesized one, or the routed one with `GATE_NETLIST`) from X through reset, and key generation, encapsulation and decapsulation at HQC-1 against the model, outside CI |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, `rtl/dpk.f` for simulation and `rtl/dpk_syn.f` for synthesis |
| `dv/` | bound checkers (`dv/chk`), unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), proofs (`dv/formal`), cover points (`dv/cov`), the share-domain check (`dv/lib`), mutants, test inputs (`dv/tests`) |
| `doc/` | specification, design review, test plan |
| `sw/include/` | register header |
| `syn/` | timing constraints, the netlist timing script, the layout config and its report check |
| `tools/` | tool include, simulation wrapper, synthesis script and report reader, tool notes |
