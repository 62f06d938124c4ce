# Dupion-KEM

Dupion-KEM is a first-order masked HQC key-encapsulation engine for a secure element. Firmware posts
128-byte descriptors to 16 per-context rings, and the block runs one HQC-structured job at a time with
every secret held as two Boolean shares. The specification is `doc/interface.rst`.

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
        |  dpk_route: stream and RAM multiplexers, scratch, RAM readers              |
        |  RAMs: dense x4, accumulator x2, coefficient x2, ciphertext, scratch x2     |
        +------+---------------------------------------------------------------------+
               |
        +------v------+
        |   dpk_dma   |---> AXI4 manager, 64-bit
        +-------------+
```

## Features

Key generation runs end to end through the real ports at every HQC parameter set with one
multiplier lane, and at HQC-1 with two and four lanes: the host admits the job, the sequencer draws seed_KEM and sigma as share pairs,
expands the seeds in the masked SHAKE256 engine, samples y and x with the masked
SampleFixedWeightVect$, samples h with SampleVect, computes s = x + h*y in the masked sparse-dense
multiplier, writes ek and the two dk share buffers, zeroizes and writes the completion record.

| unit | state |
|---|---|
| dpk_host | complete: registers, 16 contexts, rings, round robin, DESC, PARAM and WINDOW checks, records, interrupt, abort, alarm |
| dpk_dma | complete: 64-bit AXI4 manager, INCR bursts of up to 16 beats split at 4 KB, per-domain buffers, window check, drain |
| dpk_seq | key-generation program, per-unit enables, zeroization after reset, at job end, on error, abort and alarm |
| dpk_prng | complete: six Keccak-p[400] instances, reseed per job, health test, secret and salt draws |
| dpk_keccak | complete: masked Keccak-f[1600] with HPC3 chi on 16 slices, SHAKE256 with a programmable domain byte |
| dpk_conv | B2A mod 2^32, A2B of 48 bits, SubModN with its gated unmasking register, the sampler's mod-n correction |
| dpk_samp | SampleFixedWeightVect$ and SampleVect; SampleFixedWeightVect is not built |
| dpk_mul | Algorithm 2 with four lane slots, stride-two mask register, dummy entries; hiding is not built |
| dpk_rm, dpk_rs, dpk_cmp | not built |

Every unit with a datapath has its own testbench with expected values from Python (hashlib,
galois, NumPy) or from a model written from the specification. The top-level tests check every job
against the C reference model over DPI and against an independent Python recomputation, with every
bound checker on, from random initial register state.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| figure | measured | target | make target |
|---|---|---|---|
| multiplier latency, n = 17,669, omega = 66, C = 1, average of fixed seeds | 19,082 cycles (+0.16%) | 19,052 within 2% | `make test-mul` |
| multiplier latency at C = 4 (multiplier testbench), the three HQC pairs | 4,982 / 14,388 / 30,182 cycles | 4,954 / 14,358 / 30,154 within 2% | `make test-mul` |
| random bits drawn by the multiplier in one cycle | at most 81 | 81 (82 in the targets) | `make test-top-keygen`, `make test-mul` |
| SHAKE256 block of 136 bytes, absorb and squeeze | 138 cycles | 170 | `make test-keccak` |
| enabled cycles outside the host with empty rings, over 10,000 cycles | 0 | 0 | `make test-top-idle` |
| zeroization at job end | within 1,100 cycles, asserted on every job | 1,100 | `make test-top-keygen`, `make test-kg` |
| DMA throughput at zero wait | one beat per cycle each way | one beat per cycle | `make test-dma` |
| key generation, admission to completion, one lane, HQC-1 / HQC-3 / HQC-5 | 26,329 / 69,777 / 138,478 cycles | none set | `make test-kg-basic`, `make test-kg-basic-hqc5` |
| decapsulation at the smallest pair | not measured, not built | 75,000 | none |

## Known issues

Features not built yet:

- Encapsulation and decapsulation have no sequencer program. Their descriptors end with DESC without
  datapath activity. `make test-known-fail` runs `test-top-encaps`, which fails for this reason.
- dpk_rm, dpk_rs and dpk_cmp are not built and not instantiated. The key port is driven idle and its
  ready input is unused.
- The hiding mode of the multiplier is not built. Descriptors with HIDING end with DESC, so
  `test-top-keygen-hiding` in `make test-known-fail` fails.
- SampleFixedWeightVect (for r2, e and r1) is not built.
- Byte layouts are fixed. The requirements make them programmable.
- The internal public RAM that keeps the one read of ek (needed by encapsulation and decapsulation)
  is not in the RAM plan yet. At HQC-5 the ciphertext RAM cannot also hold that copy.
- Two and four multiplier lanes are checked at the top level by one test (`make test-top-keygen-equiv`,
  HQC-1, same result as one lane). The other top-level tests run one lane.
- CI runs lint, elaboration, the tests, the multiplier sweep proof and the mutants. Coverage,
  synthesis of the full design, place and route and equivalence checking are not run.

Weaknesses found by review and by the tests:

- The DMA issues a read burst only when its share domain's 32-word buffer has room for all of it, so
  eight reads are in flight only for bursts of up to four beats. Sixteen-beat bursts have two in
  flight.
- A one-word secret (k <= 8) takes its two shares from adjacent entropy words. The HQC parameter sets
  use k >= 16.
- The entropy health test does not compare the first share-1 word of a secret draw with the word
  before it, so that its register never holds both share domains.
- SubModN corrupts a result when two requests are exactly 33 unstalled cycles apart. The multiplier
  never issued that pattern in the tests, and a checker asserts it.
- The sampler's mod-n correction uses three masked adders that compute the same result as Muxes 1
  to 4 of the masked HQC paper (Section 5.2.1), not their literal structure. Its A2B runs at 48 bits
  where 18 would do, which costs 30 cycles per drain.
- The multiplier's conversion staging registers load from one shared result bus through hold
  multiplexers, as in the paper's design, so a glitch may show two conversions of one chunk
  together. This has not been reviewed further.
- At small n (m + 11 below about 4C + 70) a chunk cannot hide the next chunk's conversions, so the
  multiplier is slower there. This does not arise at the HQC sizes.
- Verilator does not build the top-level testbench with the reference model's DPI import (dynamic
  arrays on open arrays), so a coverage build runs without the model.
- Two mutants are waived as equivalent by reading, with their reasons in `dv/mutants/waived.tsv`.

## Build and test

The test command, which CI runs on a clean clone through `.ci/run`:

```
make ci
```

It builds a Python environment for the independent checks (`make venv`), then runs `make lint elab`,
`make test`, `make formal` and `make mutants`. The team's tools are named only in `tools/`; `tools/README.rst` gives their
versions and which step each runs.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped design, waivers in `rtl/lint.vlt` |
| `make elab` | synthesis elaboration of the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, from random initial register state |
| `make formal` | the multiplier sweep proof (every word read and written once per sweep, unbounded, m = 4 to 6) |
| `make mutants` | the drawn one-line faults of each unit whose tests pass (`dv/mutants/mutants.tsv`); these are deliberate test bugs applied to a copy of the tree |
| `make test-known-fail` | tests of features not built yet, expected to fail |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, `rtl/dpk.f` for simulation and `rtl/dpk_syn.f` for synthesis |
| `dv/` | bound checkers (`dv/chk`), unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), mutants, test inputs (`dv/tests`) |
| `doc/` | specification, design review, test plan |
| `sw/include/` | register header |
| `syn/` | timing constraints |
| `tools/` | tool include, simulation wrapper, tool notes |
