Design review
=============

The plan for Dupion-KEM was reviewed before design work began, by reviewers who had taken no part in
it and worked only from the requirements and the plan. Each finding is backed by a concrete case
worked through the plan step by step. The plan was then fixed, and the table keeps each finding with
its severity, the fix or the reason why there is none, and the make target that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At the HQC-3 size, u' takes 561 words of the 1,024-word accumulator and s * r2 + e another
       561. The second product overwrites u' before the compare. Decapsulation at HQC-3 and HQC-5 then
       always returns K_bar, and encapsulation loses u in the same way.
     - high
     - Right after h * r2 + r1, encapsulation writes u to memory and decapsulation folds the u'
       compare into the masked AND accumulator. Only then is the accumulator reused.
     - ``make test-kem-basic`` (HQC-3 and raised HQC-3), ``make test-kem-basic-hqc5`` and
       ``make test-kem-basic-hqc5w``: decapsulation returns the encapsulation key.
       ``make test-kem-reject`` and ``make test-kem-reject-hqc5`` run tampered ciphertexts at HQC-1
       and HQC-5.
   * - R2
     - With both share bursts of seed_dk in flight, memory returns share 0 word 0 and then share 1
       word 0 back to back, and one capture flop sees the transition between the shares. Seed shares
       taken from adjacent entropy words meet in the same way.
     - high
     - One share domain outstanding on the read channel, the share-1 read issued after the share-0
       read's last beat and an idle cycle, and RID steering into per-domain capture registers. Share 1
       word j of a W-word secret comes W + 1 entropy words after share 0 word j (five for the seeds),
       and the capture register clears between words. The
       interface specification states what remains for the integrator on the read data bus.
     - DMA and PRNG bound checkers in ``make test-dma``, ``make test-prng`` and ``make test-kg``,
       the memory model's domain checks in ``make test-top-keygen``, and the dk share loads of
       decapsulation in ``make test-kem-basic``
   * - R3
     - The reseed limit is reached in the middle of a sweep. Holding the mask shift register for the
       24-word reseed breaks property P4 as written, and shifting without fresh words would reuse
       masks.
     - medium
     - A due reseed waits for the next step or chunk boundary. P4 is stated over the multiplier's
       advance enable.
     - ``make test-prng`` (due reseed held to a boundary), ``make test-kg-reseed`` and
       ``make test-kg-backpressure`` (reseeds and entropy stalls in the sweep, P4 checker on),
       ``make test-mul`` (a long entropy stall in the middle of a sweep and stalls at chunk
       boundaries, with and without hiding, P4 checker on)
   * - R4
     - ``rst_ni`` pulses after 7 of 16 W beats of a burst, with reads outstanding, while the
       interconnect keeps running. Stale R beats and the missing W beats of the old burst corrupt the
       next job.
     - high
     - ``rst_ni`` is ARESETn of both AXI interfaces and the interconnect is reset with the block. The
       interface specification states what is lost.
     - ``make test-top-reset``, ``make test-kg-reset`` and ``make test-top-reset-ports`` in
       mid-traffic with the bus models reset together, then an access in the first cycle after
       reset
   * - R5
     - Hiding at m = 13 with t1 = 5 and j = 7 gives t2 = 5 + 6 + 7 mod 13 = t1, and one segment is
       empty or each word is swept twice. Such a case exists for each m up to 14.
     - medium
     - A job that asks for hiding with m below 16 fails with PARAM.
     - ``make test-host`` and ``make test-top-param-err`` for the PARAM case. ``make formal`` for the
       sweep at m = 16 and 17, and at m = 16 with t1 = 15 and j = 7, where the second segment
       holds one word. ``make test-mul`` runs the same start and jitter at 1 and 4 lanes.
   * - R6
     - With one compare per coefficient RAM read, the duplicate checks of r2, e and r1 alone need
       8,325 compares against a budget row of 3,500 cycles.
     - medium
     - The checks keep a bank of candidates in flops (eight in this build) and compare the whole
       bank against each RAM word read. The budget rows were recomputed.
     - ``make test-samp`` (r2, e and r1 at the smallest pair in 3,422 cycles). The decapsulation cycle
       count at the smallest pair is measured against 75,000 by ``make test-kem-cycles``.
   * - R7
     - The reset and alarm synchronizers sat outside dpk_host and are clocked while the block is
       idle, so the idle target fails by construction.
     - medium
     - Both synchronizers are placed in dpk_host.
     - ``make test-top-idle``
   * - R8
     - A masked argmax kept as a running maximum has about 21 registered stages inside its loop. At
       128 candidates per codeword that is about 124,000 cycles for 46 codewords.
     - medium
     - A pairwise tournament with one masked comparator per tree level, overlapped with the
       conversion of the next codeword.
     - ``make test-rm`` (46 codewords at rm_dup 3 in 6,472 cycles without stalls) and
       ``make test-kem-cycles`` (decapsulation at the smallest pair)
   * - R9
     - Hiding needs a select bit every cycle and t1 and j every chunk, but the multiplier's field had
       no bits for t1 and j, and an 82nd bit would break the 81-bit figure of the requirements.
     - medium
     - The 17 auxiliary bits are shared in time between SubModN, the s_A^(1) sampler, the t1 and j
       sampler and a buffer of hiding select bits. The multiplier draws at most 81 bits per cycle
       with and without hiding.
     - ``make test-mul`` (randomness checker at 1, 2 and 4 lanes, with and without hiding, peak bits
       per cycle printed), ``make test-top-keygen`` and ``make test-top-keygen-hiding``
   * - R10
     - Read literally, "every random bit is used once" fails on the stride-two taps (mask word rho_c
       feeds four branches over seven cycles and the combined word sigma) and on the blinding bits
       that SubModN shares. Such a checker fires on each chunk.
     - medium
     - The rule is that every mask word, as the masked HQC paper defines it, is used once. The two
       reuses above are listed and no other is allowed.
     - P4 checker and randomness-use checker in ``make test-mul`` (with and without hiding at 1, 2
       and 4 lanes) and ``make test-kg``
   * - R11
     - Key generation's first step (entropy into the scratch), the load of c in decapsulation and
       Encode(m) have no route, and a squeeze into SampleFixedWeightVect$ needs three units in one
       step.
     - medium
     - The entropy draw, the ciphertext RAM and the Reed-Solomon encoder are stream endpoints, and a
       step can enable any set of units.
     - ``make test-top-keygen``, ``make test-kg`` and ``make test-kem-basic``

Second review
-------------

A second review of the plan worked five more cases through it. All five held.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With K_bar = J(H(ek) || sigma || theta'), all tampered ciphertexts that decode to the same m'
       with the same salt get the same rejection key. Adding errors to a ciphertext one at a time and
       watching when the key changes turns decapsulation into a decoding oracle.
     - high
     - K_bar = J(H(ek) || sigma || c), with c = u || v || salt as held in the ciphertext RAM and the
       scratch. Since the two-pass compare, decapsulation takes u, v and the salt of J from the
       ciphertext RAM alone, exactly as read, and the scratch holds none of them.
     - ``make test-kem-reject`` and ``make test-kem-reject-hqc5``: six tampered ciphertexts give
       the model's K_bar, all different.
   * - S2
     - ek was read twice, once for H(ek) and once to load s. A bus master that rewrites s between the
       two reads makes the job use an s that H(ek) never covered.
     - high
     - ek is read once, at the point where the dense RAMs are free. H(ek) absorbs its fields while s
       goes from the same stream into every active dense RAM copy and seed_ek into the scratch.
     - ``make test-kem-once``: the memory model rewrites ek, dk and the ciphertext right after their
       reads, and the results equal those of the original buffers; each buffer is read once.
   * - S3
     - The four-candidate duplicate check compared each candidate with the original values of the
       other bank members. When support[i] is replaced by i and support[i - 1] equals i, the
       collision is missed and r2, e or r1 loses weight.
     - high
     - Each candidate is resolved against the final values of the bank members above it (for
       SampleFixedWeightVect$, before it), including members just replaced or accepted.
     - ``make test-samp`` (two equal samples in one bank)
   * - S4
     - The plan gave no outcome for a completion record due when the completion ring is full. Writing
       it would overwrite a record that firmware has not read, and holding it would stall all
       contexts.
     - medium
     - Firmware advances a consumer index, CPL_HEAD. Admission skips a context with no free
       record, which stays pending without loss or error.
     - ``make test-host`` and ``make test-top-cpl-full``
   * - S5
     - The requirements make byte layouts programmable, but the plan fixes one layout.
     - medium
     - Per-field byte offsets, packed vectors, per-hash field order and domain byte position, a
       byte aligner in the route and byte-exact absorb in dpk_keccak.
     - ``make test-kg-layout``, ``make test-kem-layout``, ``make test-top-param-layout``

Review of the revised data movement
-----------------------------------

One reviewer read the requirements and the revised plan (one read of ek, K_bar over c, byte layouts,
128-word read buffers, SubModN returning to zero, the budget). No failing case was found for the
buffer sizes at HQC-5 with raised weights, the two-sink stream, the aligners against the masking
rules or constant time. The budget was recomputed and stays under 75,000.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - n = 17,669 leaves three padding bits in u's last byte. A ciphertext with one of them set
       decodes to the same m', and a compare over n bits accepts it and returns the honest key.
     - high
     - u and v are compared over their full packed byte length, padding bits included. Loads into
       the dense RAMs clear the bits at and above n.
     - ``make test-kem-reject`` (a padding bit of u set returns K_bar) and ``make test-kem-layout``
       (padding bits of s set in ek). A padding bit of v cannot arise, because l is a multiple of
       128.
   * - T2
     - A layout with a 24-byte salt at n = 65,535 needs 2,049 ciphertext words, and overlapping
       fields let u overwrite the first byte of v. No check catches either.
     - medium
     - PARAM at admission for a ciphertext extent over 16,384 bytes, overlapping fields of one
       buffer, fields outside their buffer, and seed or salt lengths over their scratch slots.
     - ``make test-top-param-layout`` and ``make test-host``
   * - T3
     - Hashing a buffer's raw byte range puts gap bytes into H(ek) and K_bar, which no layout setting
       controls.
     - medium
     - Each hash absorbs its fields in the programmed order and never the gap bytes.
     - ``make test-kg-layout`` and ``make test-kem-layout`` (layouts with gaps between fields)

Review of the closure revisions
-------------------------------

After the complete block was built, the plan was revised for the decapsulation address rule, an early
reseed before a multiplication, unit clock gates, gated registers for the multiplier's arithmetic
shares and one-word secrets. One reviewer read the requirements and the revised plan. One-word
secrets and the requirements' figures held in every case tried.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - ek is read at the absorb rate, so the DMA issues its last burst while up to 128 words still
       wait in the read buffer. A DMA clock gate that closes when nothing is outstanding on the bus
       stops the buffer's read pointer, H(ek) never finishes and the job hangs. The same gate leaves
       dk share words in the buffers with no clock for zeroization.
     - high
     - The DMA's gate stays open while a command has undelivered words, a buffer holds data, a
       write response is pending or zeroization runs. Every unit's gate is open during
       zeroization, abort and alarm handling. The DMA checker asserts that the gate is open
       whenever a buffer holds data.
     - ``make test-kem-reads`` (encapsulation and decapsulation at 40 cycles of read latency),
       ``make test-top-alarm`` and ``make test-top-alarm-run`` (read buffers zero at the end of each
       drain, after a job and after an alarm), ``make test-top-power-steps``
   * - U2
     - An alarm arrives while the unmasking register drives s_2 - s_A^(1) and a gated holding
       register holds s_0 - s_A^(1). Opening its gate to clear it loads s_2 - s_A^(1), and the
       transition shows s_0 - s_2, a difference of two support indices (P3).
     - high
     - Abort and alarm clear the unmasking register first and open the holding gates a cycle later
       on a zero bus. A holding gate opens only while the bus carries that register's own
       conversion or zero, and a checker asserts it.
     - ``make test-mul`` (a clear at every cycle offset of one chunk's conversions, with and
       without hiding, the share register gate checker on and a full product checked after),
       ``make test-top-mul-abort-offsets`` (an abort and an alarm whose clear lands at every cycle
       of the same span at the top level, with and without hiding) and ``make check-domains-mul``
       (no register input cone reaches two staged shares of a chunk)
   * - U3
     - A ciphertext that differs only in its salt changes theta' and with it the dense RAM read
       addresses of the re-encryption. A comparison with the valid twin alone would hide that the
       requirement is not met as written.
     - medium
     - The interface specification states the departure forced by Algorithm 2 of the masked HQC
       paper, with its reason. Against the original valid ciphertext, the cycles, the AXI requests
       and every RAM signal except the dense read addresses within multiplier steps are compared
       literally. Against the valid twin, everything is.
     - ``make test-kem-reject`` (HQC-1) and ``make test-kem-reject-hqc5`` (HQC-5), both
       comparisons for each tampered class
   * - U4
     - The length of a multiplication varies with the rejection sampling of s_A^(1), and at one lane
       and the largest sizes it exceeds any practical limit, so no reseed inside a multiplication
       cannot be promised in general.
     - low
     - Before a multiplication the sequencer reseeds early when fewer steps are left than an upper
       bound on the multiplication's steps. Longer multiplications still reseed at chunk
       boundaries.
     - ``make test-top-mul-latency`` (reset limit, four lanes, the three HQC pairs against 2%, each
       job printed), ``make test-top-mul-reseed-sweeps`` (the six parameter sets at four lanes with
       and without hiding at the reset limit, no reseed inside a sweep and the early reseeds
       counted) and ``make test-top-mul-stall`` (limits of 16 and 5 steps, reseeds at chunk
       boundaries with the P4 checker on and every product checked)

Review of the conformance plan
------------------------------

After the first release the plan was extended for conformance to the HQC standard, a known-answer
mode, the reset value of the reseed limit and a PRNG step held part-used by the Reed-Muller decoder.
One reviewer read the requirements and the extended plan. V1 to V4 are the cases found in the
conformance plan, and they were fixed as the conformance work was built. V5 and V6 come from the
first release's own tests and known-issues list. The reviewer worked the plan's fix for
each through and found it to hold. The clock gate fault in V5 was found later, by the test that
counts reseeds inside sweeps. V7 to V9 are questions that the first release's known-issues list left
open about its implementation, answered by the runs named.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A known-answer key generation with a supplied seed_KEM gives another ek and dk than the
       standard at every level. The first release draws sigma and applies I once, where the standard
       derives sigma and seed_PKE from seed_KEM first, and G and J as SHAKE256 give other K and theta
       than the standard's SHA3 instances. No parameter value can fix either.
     - high
     - The standard's key schedule is a microcode variant of key generation (ks_std), and dpk_keccak
       takes a padding suffix and a rate per hash from the parameter block (hash_sha3,
       hash_rate72). The sampler rules that the fields could not express (fw_be, fw_chunk, fwr_pad)
       and the length of sigma (sigma_bytes) are fields too. Each is zero in the first-release
       blocks, which keep their outputs and cycles.
     - ``make test-hqc-interop`` (the three levels in both directions, tampered ciphertexts, and
       known-answer key generations equal to the package's key pairs byte for byte),
       ``make test-conformance`` (the C model and the Python reference against the package), every
       first-release test in ``make test``
   * - V2
     - The standard's dk contains ek. Reading ek out of the masked dk share buffers would need both
       share streams at once, and a separate ek copy fed by the test would leave the dk input
       untested.
     - high
     - ek stays in its public buffer and is read once. A dk conforms when ek followed by the XOR of
       the dk share buffers equals the standard's dk, and a decapsulation never reads ek from them.
     - ``make test-hqc-interop`` and ``make test-conformance``, which split each of the package's
       dk that way and check its ek part against the package's ek
   * - V3
     - The HQC implementations behind the other bindings found follow an older revision (64-byte
       shared secret, no H(ek), I or J), and one needs a library download at import time. Tuning
       parameter blocks until such a check passes would conform the engine to the wrong revision.
     - high
     - The checks import pqcrypto 1.0.0, pinned in the project's environment, whose HQC has the
       standard's sizes. Its Python binding has no seeded entry points, so byte-for-byte
       comparisons from the same seeds are made against the C model, and the package's key pairs
       are rebuilt from the seed_KEM that its dk carries.
     - ``make test-hqc-sizes`` (the package's sizes at each level)
   * - V4
     - Firmware enables the known-answer mode, a context admits a key generation with supplied
       seeds, and firmware then sets the lock and hands over. The job completes with a key from the
       supplied seed, and nothing tells production firmware so. A global enable also admits other
       contexts' supplied-seed jobs, and a decapsulation with the flag passes admission.
     - medium
     - KA_CTRL holds a 16-bit per-context enable mask and a lock that is sticky until reset. The
       completion record carries a supplied-inputs bit. The flag on a decapsulation, or with the
       context's bit clear, ends with DESC before any buffer is read.
     - ``make test-top-kat-lock``, ``make test-top-kat-desc``, ``make test-top-kat-mix``,
       ``make test-host``
   * - V5
     - At the reset RESEED_LIMIT of 4,096 a four-lane HQC-1 multiplication needs about 4,950 PRNG
       steps, so a reseed falls inside it and the multiplier misses its latency target (+2.01%).
       The tests then showed that the reseed before a multiplication was never taken, because the
       PRNG's clock gate stayed shut in the sequencer's early reseed state.
     - medium
     - The reset value is at least the largest early-reseed bound of a four-lane multiplication
       with hiding over the six parameter sets (35,092 steps), and is 36,864. The PRNG's gate is
       open in the early reseed state, and the sequencer checker asserts that every enabled unit
       has its clock.
     - ``make test-top-mul-latency``, ``make test-top-mul-reseed-sweeps``, ``make test-kem-cycles``
       (a decapsulation at the reset value and at a limit of 4,096)
   * - V6
     - While the Reed-Muller decoder holds part of a PRNG step, the keccak and mul fields wait for a
       draw of the sampling field. A microcode order that puts a keccak or multiplier step after the
       decoder with no sampling draw between hangs the job.
     - medium
     - A keccak or mul want ends a held step, and the next step is offered in the following cycle.
       The PRNG checker asserts the one-cycle bound, and the sequencer checker that dpk_rm never
       runs beside dpk_keccak or dpk_mul.
     - ``make test-prng`` (decoder windows followed by keccak and mul wants), ``make
       formal-prng-progress`` (the bound by k-induction), ``make formal-prng-fields`` (every bit
       used once), the keccak and mul draw proofs in ``make formal``
   * - V7
     - The netlist view of synthesis missed the clock by 58.6 ps from the Reed-Solomon decoder's step
       register, whose decoded forms drove nets of up to 186 loads into the syndrome registers, and
       the failing path moved between runs with small changes.
     - low
     - The step register has one copy per group of three public lanes, each copy driving at most
       36 loads, and the Reed-Solomon checker asserts that every copy equals the register.
     - ``make synth`` (the twenty worst paths), ``make test-rs``
   * - V8
     - The layout flow reported about 430 ps of clock skew against a balanced tree, unexplained.
     - low
     - None needed. The figure is the clock gating check of the route's gate cell, whose clock pin
       sits ahead of the branch it drives. The latency spread over all register and RAM clock pins is
       reported beside it.
     - ``make pnr`` (skew, latency spread and worst hold slack at WC and BC)
   * - V9
     - The byte aligner's hold assertion fires if the route is disabled while an aligner word waits
       for its sink, and it was not known whether the sequencer can do that.
     - medium
     - None needed in the RTL. The sequencer never ends a step or disables the route while the
       aligner holds a word, except in the drain of a stopped job, where the clear discards it. The
       top-level checker asserts this in every test.
     - ``make formal-route`` (the step-end rule by induction), ``make test-top-align-stop``

Review of the fault-resistance plan
-----------------------------------

After release 1.1 the plan was extended so that the compare and the key select resist fault
injection. The extension brought a fault model, two compare passes on separate hardware, pass
counts, the infective select and a zeroization ahead of the key's departure. One reviewer read the
requirements and the extended plan. The cases that held were skipped initializations and compare
steps, an early last bit, a stuck strobe, transients on the streams that both passes share, a flip
of either pass result, of a gadget term or of R, a jump of the program counter back over the
compares, abort, alarm, BUS and ENTROPY during the new steps, and a decapsulation descriptor with
SUPPLIED set. The budget held with pass B at 553 words for HQC-1 and 1,801 for HQC-5, and so did the
width of the sampling field.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - In the plan's decapsulation order, the zeroization that ends the job came before the select.
       The select would then read cleared inputs, and every decapsulation would return a zero key.
     - high
     - The select writes K into the output register of dpk_cmp. The secret RAMs and the scratch are
       zeroized next, K is written and offered from that register, and dpk_cmp, the DMA write
       buffers and the write aligner are cleared last.
     - Every decapsulation test against the model, and ``make test-top-key-zero`` (every secret RAM
       word and scratch word reads zero when the key starts to leave)
   * - W2
     - The plan took K' xor K_bar to be harmless, but a fault-free run of a tampered ciphertext
       hands its K_bar to the attacker. One flipped bit of the scratch read select while the select
       fetches K_bar brings in a word of K' xor K_bar instead, and its XOR with K_bar is K'. A flipped
       write select during G, or a command bit that sends streamed words to the key port, has the
       same result.
     - high
     - The property and every campaign treat K' xor K_bar as K'. K_bar and K' are squeezed from the
       sponge straight into registers of dpk_cmp, each loaded once per job under a load count that
       the select checks, and the select's operands are wired to those registers with no address
       or multiplexer in between. The key port is driven in its own step only, from the output
       register.
     - ``make test-cmp-fault``, ``make test-top-fault-sample`` and ``make test-top-fault`` (outside
       CI), each checking every output word against K' and K' xor K_bar.
       ``make test-top-fault-keysel`` (every scratch and route select bit flipped in the key steps)
   * - W3
     - With K_bar in a reused scratch slot, a skipped J squeeze leaves the slot's earlier value
       there. That value is seed_dk, and the select sends it out as the key. The planned skip
       campaign did not cover the J and G steps.
     - high
     - K' and K_bar no longer pass through the scratch (W2), and their registers are zero when
       each decapsulation starts. A campaign skips every decapsulation step once.
     - ``make test-top-skip`` (outside CI) and ``make test-top-skip-sample``, the J and G squeezes
       included
   * - W4
     - Once the zeroization comes before the key writes, the key's shares remain in the DMA write
       buffers and the write aligner when the next job starts. A skipped final clear in one job and
       a skipped select in the next would then hand the first job's key to the second job's
       context.
     - medium
     - After the last key write or beat the sequencer clears dpk_cmp, the DMA write buffers and the
       write aligner. The key registers of dpk_cmp are also cleared at the start of every
       decapsulation.
     - ``make test-top-key-clear`` (each key delivery) and the two-job case of
       ``make test-top-skip``, with the jobs in different contexts
   * - W5
     - The plan's compare paragraph still described one accumulator and a select that fetched its
       keys from the scratch. Under the new order that select returns K' xor K_bar for a valid
       ciphertext.
     - medium
     - The paragraph now gives the two passes, the key registers in dpk_cmp and the infective
       select, and the interface specification follows it.
     - Every decapsulation test against the model, ``make test-cmp`` and ``make formal-cmp-select``
   * - X4
     - A load enable of dpk_cmp's output register stuck at 0 stops the select's loads, so a valid
       decapsulation delivers two zero shares with status OK. A skipped key write leaves the K
       buffer's old contents, for example a K_bar the attacker knows, with status OK.
     - high
     - dpk_cmp counts the word loads of its output register, and the key steps run only when the
       count shows exactly one complete select. The host counts the key bytes written to each K
       buffer and the key port's beats in each share, and the record carries the new status KEY
       when a count differs from the descriptor's request. The planned random load of the output
       register was not built.
     - ``make test-cmp`` and ``make test-cmp-fault`` (load enable stuck at 0 and 1, select cut short
       by its draw counter, a zero key forbidden), ``make test-host`` (each count off gives KEY),
       ``make test-top-key-status`` (skips of the select and of each key step, the load enable
       stuck, the cut-short select), the fault, select-flip and skip campaigns with a zero key and
       an OK record after a missing delivery as forbidden outputs, ``make formal-cmp-select`` and
       ``make formal-seq-keys``
