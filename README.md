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
without the hiding mode (`make test-kem-basic`, `make test-kem-hiding`). Byte layouts of ek, dk and the ciphertext, the order of every hash input
and the position of its domain byte are programmable per job. The shared secret leaves through
memory as two share buffers, through the key port, or both.

| unit | contents |
|---|---|
| dpk_host | registers, 16 contexts with rings, windows and interrupt enables, round robin, DESC, PARAM (layout included) and WINDOW checks, records, abort, alarm |
| dpk_dma | 64-bit AXI4 manager, INCR bursts of up to 16 beats split at 4 KB, a 128-word read buffer per share domain, eight reads in flight, byte strobes from the write stream |
| dpk_seq | key-generation, encapsulation and decapsulation programs, registered step commands, per-step unit enables, zeroization after reset, at job end, on error, abort and alarm |
| dpk_prng | six Keccak-p[400] instances, reseed per job, health test, secret and salt draws |
| dpk_keccak | masked Keccak-f[1600] with HPC3 chi on 16 slices, SHAKE256 with byte-exact absorb at any rate position, domain byte first or last |
| dpk_conv | B2A mod 2^32, A2B, SubModN with its gated unmasking register and a one-cycle hold that keeps passes apart |
| dpk_samp | SampleFixedWeightVect$ (Barrett), constant-time SampleFixedWeightVect with masked duplicate resolution, SampleVect |
| dpk_mul | Algorithm 2 with four lanes, stride-two mask register, dummy entries, the two-segment hiding sweep |
| dpk_rm | masked RM(1,7) decoder (bit B2A, sharewise Hadamard transform, masked tournament argmax) and sharewise encoder |
| dpk_rs | masked Reed-Solomon decoder over GF(2^8) (syndromes, fixed Berlekamp-Massey, Chien, Forney) and sharewise LFSR encoder |
| dpk_cmp | masked word compare with an HPC3 AND accumulator, masked key select, key port |

Unit testbenches exist for the multiplier, the decoders, the conversions, the samplers, Keccak, the
DMA and the host, with expected values from Python (hashlib, galois, reedsolo, NumPy) or from a
model written from the specification. The top-level tests check every job against the C reference
model over DPI and against an independent Python recomputation, with every bound checker on, from
random initial register state.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | make target |
|---|---|---|---|
| decapsulation at n = 17,669, four lanes, zero-wait memory, doorbell to completion | 42,658 cycles | at most 75,000 | `make test-kem-cycles` |
| key generation and encapsulation at the same setting | 25,525 and 22,216 cycles | none set | `make test-kem-cycles` |
| multiplier latency at C = 4, the three HQC pairs, multiplier testbench | 5,000 / 14,411 / 30,215 cycles | 4,954 / 14,358 / 30,154 within 2% | `make test-mul` |
| multiplier latency at C = 4, top level, reseeds outside the sweep | 4,998 / 14,410 / 30,215 cycles | as above | `make test-top-mul-latency-noreseed` |
| multiplier latency at C = 4, top level, RESEED_LIMIT at its reset value | 5,100 / 14,565 / 30,571 cycles (+2.95%, +1.44%, +1.38%) | as above | `make test-top-mul-latency` (known failure) |
| multiplier latency at C = 1, n = 17,669, omega = 66 | 19,149 cycles (+0.51%) | 19,052 within 2% | `make test-mul` |
| cycles that hiding adds per chunk | 4.41 / 4.40 / 4.24 | at most 5 | `make test-mul` |
| random bits drawn by the multiplier in one cycle, 1, 2 and 4 lanes, hiding on and off | at most 81 | 81 (82 in the targets) | `make test-top-mul-lanes`, `make test-top-mul-lanes-hiding` |
| enabled units and selected RAMs with empty rings over 10,000 cycles, after jobs of every operation | 0 | 0 | `make test-top-power`, `make test-top-idle` |
| SHAKE256 block of 136 bytes, absorb and squeeze | 138 cycles | 170 | `make test-keccak` |
| DMA: sixteen-beat reads in flight at 32 cycles of read latency, beats per cycle at zero wait | 8, one beat per cycle each way | 8, one | `make test-dma` |
| sixteen-beat reads in flight at the top level, 40 cycles of read latency, all three operations | 8 | 8 | `make test-kem-reads` |
| Reed-Muller decode of 46 codewords at rm_dup 3 | 6,472 cycles | 9,000 (budget) | `make test-rm` |
| Reed-Solomon decode at (46, 16, 15) | 1,294 cycles, the same for every error count | 3,000 (budget) | `make test-rs` |
| r2, e and r1 by SampleFixedWeightVect at omega_r = 75 | 3,420 cycles | 4,000 (budget) | `make test-samp` |
| synthesis at the ASAP7 slow corner, 384 MHz: worst slack (netlist / layout estimate / static timing without wires) | -87.6 / +14.6 / +492.2 ps | 0 or more | `make synth` |
| cell area, flops | 103,042 um2, 94,525 flops | none set | `make synth` |

`make synth` runs outside CI and prints the ten worst paths, the area and the flops per unit.

## Known issues

Failing tests, kept in `make test-known-fail`:

- `test-kem-reject`: a tampered ciphertext that changes theta' (a changed salt, or v broken past the
  decoding radius) gives the model's K_bar with the same cycle count, but the multiplier then reads
  the dense RAMs at other addresses, because the addresses follow the masked support indices. They
  are uniform under the masks but not the same sequence as for the valid ciphertext on the same
  entropy words, which the requirements ask for.
- `test-top-mul-latency`: at the reset value of RESEED_LIMIT a reseed falls inside the sweep at
  HQC-1, and the four-lane average is 2.95% over the target. The other pairs are within 2%, and so
  is HQC-1 when the reseeds fall outside the sweep.

Missed figure:

- `make synth`: the synthesized netlist's own timing misses the clock on one group of paths, from
  the multiplier's segment lengths (`u_mul/u_ctrl.seg_len_q`) through the segment selection to the
  dense read addresses of the four lanes. The last run gave -87.6 ps (total -7,014.5 ps), an
  earlier run of the same RTL -44.0 ps, because synthesis sizes the logic differently from run to
  run. The layout estimate meets the clock by 14.6 ps and static timing without wires by 492.2 ps. One restructuring that took an
  adder off the path broke the product in `make test-mul` and was withdrawn. Every other path,
  including the sequencer's command path and the sampler's scaling fixed before, meets the clock
  in all three views.

Not run or not measured:

- No coverage target. The Verilator build of the top-level testbench did not finish its C++
  compile within 20 minutes, and the reference model's open-array DPI import does not build in
  Verilator, so line and branch coverage of the top level is not measured.
- Place and route and equivalence checking have no make target and were not run on this build.
  The synthesis layout estimate meets the clock with no margin, on a PRNG round path.
- Two top-level testbenches (`tb_dpk_top` and `tb_dpk_kg`) share one harness and one reference
  model, but their scoreboards are separate.

Weaknesses found by review and by the tests:

- Masking is checked by bound checkers, by share-domain dependence checks on the elaborated netlists
  of dpk_rm and dpk_cmp, and by reading. There is no leakage test and no probing proof. The domain
  check trusts the gadgets and does not see a share-dependent enable of a register of the same
  share domain or of a gadget.
- The multiplier's conversion staging registers still load from one result bus through hold
  multiplexers. Transitions are checked to return to zero, but a glitch at the multiplexer input can
  show two shares of one chunk together.
- dpk_rm draws a whole 640-bit sampling word on every advancing cycle, about 3.8 times the bits it
  uses, so one HQC-1 decode steps the PRNG about 6,470 times and a small RESEED_LIMIT adds stalls.
- The DMA read buffer's macro keeps the last word read between commands until the sweep at job end.
- n1 = 128 with delta = 32 is tested in the Reed-Solomon testbench only, because its k = 64 is
  above the specification's k <= 32.
- A one-word secret (k <= 8) takes its two shares from adjacent entropy words. The HQC parameter
  sets use k >= 16.
- The entropy health test does not compare the first share-1 word of a secret draw with the word
  before it, so that its register never holds both share domains.
- At small n (m + 12 below about 4C + 70) a chunk cannot hide the next chunk's conversions, so the
  multiplier is slower there. This does not arise at the HQC sizes.
- Synthesis keeps equal registers apart, because merging them joined registers of the masked adders.
- Two mutants are waived as equivalent by reading, with their reasons in `dv/mutants/waived.tsv`.

## Build and test

The test command, which CI runs on a clean clone through `.ci/run`:

```
make ci
```

It builds a Python environment for the independent checks (`make venv`), then runs `make lint elab`,
`make test`, `make formal` and `make mutants`. The team's tools are named only in `tools/`;
`tools/README.rst` gives their versions and which step each runs.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped design, waivers in `rtl/lint.vlt` |
| `make elab` | synthesis elaboration of the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, from random initial register state |
| `make formal` | the multiplier sweep proofs (each word read and written once per sweep, with and without hiding, unbounded by 2-induction at m = 4, 6, 16 and 17 and at m = 16 with t1 = 15 and j = 7) |
| `make mutants` | the 30 drawn one-line faults (`dv/mutants/mutants.tsv`); these are deliberate test bugs applied to a copy of the tree |
| `make test-known-fail` | the failing tests listed above |
| `make synth` | synthesis and timing of the whole design, outside CI |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, `rtl/dpk.f` for simulation and `rtl/dpk_syn.f` for synthesis |
| `dv/` | bound checkers (`dv/chk`), unit testbenches (`dv/unit`), the top-level testbenches (`dv/tb`), the C reference model (`dv/model`), proofs, mutants, test inputs (`dv/tests`) |
| `doc/` | specification, design review, test plan |
| `sw/include/` | register header |
| `syn/` | timing constraints and the netlist timing script |
| `tools/` | tool include, simulation wrapper, synthesis script and report reader, tool notes |
