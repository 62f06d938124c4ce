Test plan
=========

Dupion-KEM is verified against its interface specification. Expected values come from the C
reference model, called from the testbench over DPI, or from an independent implementation:
``hashlib.shake_256`` for SHAKE256, galois and NumPy for products in GF(2)[x]/(x^n - 1), and galois
and reedsolo for Reed-Solomon decoding. No expected value is taken from the design.

Top-level tests (``top_<name>``) drive ``dpk_top`` through behavioural models of the register
driver, the memory, the entropy source and the key-port consumer. Unit tests (``unit_<unit>_<name>``)
cover the hardest units on their own. Each test runs on a fixed seed with the bound checkers on,
starts from random flop state where the simulator allows it, and applies random backpressure on all
valid/ready interfaces unless its row says otherwise. The parameter sets are the three (n, omega)
pairs of the masked HQC paper and the same pairs with each weight raised by one.

.. list-table:: Parameter sets
   :header-rows: 1
   :widths: 14 12 10 10 10 8 8 8 10 10

   * - Set
     - n
     - omega
     - omega_r
     - n1
     - k
     - delta
     - rm_dup
     - l
     - n_mu
   * - HQC-1
     - 17,669
     - 66
     - 75
     - 46
     - 16
     - 15
     - 3
     - 17,664
     - 949
   * - HQC-3
     - 35,851
     - 100
     - 114
     - 56
     - 24
     - 16
     - 5
     - 35,840
     - 467
   * - HQC-5
     - 57,637
     - 131
     - 149
     - 90
     - 32
     - 29
     - 5
     - 57,600
     - 291

Each test below is run by the make target of the same name, with ``test-`` in front and dashes for
underscores, unless its section names another target. A test named ``unit_`` and a unit is a case
of that unit's testbench and runs in ``make test-`` and the unit (``unit_dma_bursts`` in
``make test-dma``).
dpk_rm and dpk_rs are tested as units.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_regs``
     - Reset value of each register, read-only registers ignore writes with OKAY, read-write masks
       per field, WSTRB per byte, unmapped addresses answer SLVERR with data zero, address bits [1:0]
       ignored
     - each register read and written, AW before W, W before AW, both together, each strobe byte,
       SLVERR on read and on write
   * - ``top_regs_collide``
     - A write and a read of one register are driven onto the register port together, and also
       with the read one and two cycles early or late. On read-write, read-only and W1C registers a
       read accepted before or in the same cycle as the write returns the old value, a later read
       the old or the new value, and a read after the write response the new value. A W1C of
       IRQ.DONE is then started at 17 offsets, one cycle apart, around the release of a held
       record response, first with DONE clear and then with DONE still set by the job before. With
       DONE clear every completion shows on ``irq_o``. With DONE set the result must move once
       from a clear before the set to a clear after it, with one offset between them that leaves
       DONE set without a gap. The sweep runs with a memory without wait states.
     - ``cov_collide_rw``, ``cov_collide_ro``, ``cov_collide_w1c``, ``cov_irq_clear_before_set``,
       ``cov_irq_clear_with_set``, ``cov_irq_clear_after_set``

Admission and errors
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_rr``
     - Round-robin order over the sixteen contexts, context 0 first after reset, skipping contexts
       that are disabled, empty, have a ring below 2 entries or a full completion ring
     - each context admitted, wrap from 15 to 0, each reason for a skip
   * - ``top_desc_err``
     - Each DESC rule broken alone gives DESC with tag and opcode from the descriptor and no datapath
       activity (``seq_all_unit_en`` stays zero)
     - each rule, misaligned unused address word, key flags per opcode
   * - ``top_param_err``
     - Each PARAM rule broken alone gives PARAM, with each limit passed and failed at its boundary.
       Hiding with m = 15 fails and with m = 16 passes (R5).
     - each rule, n = 64 and 65535, 2 * omega + 64 = 512, 3 * omega_r = 510 and 513, delta = 32, k = 32
   * - ``top_window``
     - The parameter block and each used buffer, one byte outside the window at each end, give
       WINDOW. Unused address words outside the window pass. K buffers are checked only with KEY_MEM.
     - each buffer per opcode, low end, high end, window with WIN_END at or below WIN_BASE
   * - ``top_check_order``
     - Descriptors that fail every set of two to five checks, and each check alone, in three
       rounds with a random opcode, parameter set and way to fail each check. The checks are DESC,
       WINDOW on the parameter block, BUS on the parameter fetch, PARAM and WINDOW on a used
       buffer. The record carries the status of the first failing check in that order with the
       descriptor's tag and opcode, and agrees with the reference model wherever the first check
       is not BUS, which the model does not know. The parameter block is read only once its window
       check has passed, nothing else is read or written, no entropy word is taken, and
       ``seq_all_unit_en`` and ``ram_any_cs`` stay zero.
     - ``cov_order_desc_param_window`` and the other nine pairs of checks named the same way,
       ``cov_order_all``
   * - ``top_bus_err``
     - SLVERR and DECERR on the descriptor fetch (BUS, tag and opcode zero), on the parameter block,
       on a job's read and write beats (BUS after the drain), and on the record write (ring fault,
       CPL_TAIL unchanged)
     - each response code in each phase
   * - ``top_entropy_err``
     - Runs of identical entropy words are placed at chosen word indices of key generations and
       encapsulations of the small set. A run of two words at cutoffs 0, 1 and 2, and a run as
       long as the cutoff at 16 and 255, that starts in the reseed words or in the draws ends the
       job with ENTROPY. The job takes no word after the run's last, writes nothing but its record,
       leaves the secret RAMs zeroized and stays enabled, and its record agrees with the reference
       model. A run one word shorter passes at 16 and 255, and a job without a run passes at each
       cutoff, both checked against the model. Runs of 255 words and the encapsulation at 16 use
       RESEED_LIMIT 16, so that the job takes enough words. The entropy source keeps its valid
       high, because a word it drops is computed again once the run has ended.
     - ``cov_entropy_cutoff0_reseed`` to ``cov_entropy_cutoff255_reseed`` and
       ``cov_entropy_cutoff0_draw`` to ``cov_entropy_cutoff255_draw`` for cutoffs 0, 1, 2, 16 and
       255, ``cov_entropy_cutoff16_pass``, ``cov_entropy_cutoff255_pass``
   * - ``unit_host_key``
     - An encapsulation or decapsulation ends with KEY in place of OK when the key bytes written to
       either key buffer differ from 32 with KEY_MEM (0 without), or the key port beats of either
       share differ from one with KEY_PORT (0 without). A key generation expects none. ENTROPY,
       BUS, ABORT and ALARM are kept over a miscount. KEY sets LAST_STATUS and IRQ.DONE and leaves
       ENABLE set. The counts start from zero at each job, and key bytes after the sequencer's done
       count for no job. The bound checker counts each job's key strobe bytes and key port beats
       itself, from the start to the sequencer's done. It asserts that a record with KEY follows a
       sequencer status of OK (``key_after_ok_a``), and that after such a job a record of OK or KEY
       carries KEY exactly when its counts differ from the descriptor
       (``key_when_counts_differ_a``).
     - share short by a byte and by a word, share missing, both writes in share 0, share 0 twice,
       a byte and a word over, 160 bytes to one share, port beat missing, port beat twice, both port
       beats in share 0, five port beats in one share, each delivery not asked for, key delivery in
       a key generation, correct delivery after a miscount

Rings
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_rings``
     - DESC_HEAD and CPL_TAIL wrap with next(i), the descriptor index in the record, DESC_TAIL at or
       above DESC_SIZE, CPL_FULL after reset and with a full ring
     - ring sizes 2, 3 and 16, wrap of each index, completion ring full
   * - ``top_cpl_full``
     - One context's completion ring stays full while the other contexts keep running. The context is
       skipped, stays pending, and resumes once CPL_HEAD moves. No record is lost or duplicated (S4).
     - skip while others are admitted, CPL_HEAD write in the cycle of a completion
   * - ``top_ring_fault``
     - A descriptor slot or completion slot outside the window disables the context with RING_FAULT
       and IRQ.FAULT, fetches nothing and writes no record. A CTRL write that sets ENABLE clears the
       fault.
     - descriptor slot out, completion slot out, clear by ENABLE
   * - ``top_doorbell_race``
     - Context 2 has its record written and the write response held while context 5 is pending.
       The response is released and the doorbell of context 3 is written at 21 offsets around it,
       one cycle apart, with a memory without wait states. A doorbell answered before the response
       returns must be admitted ahead of context 5, and one written after the fetch of context 5
       behind it. Between them either order is allowed, and the order may change only once along
       the sweep. Further sweeps ring a second descriptor of a pending context, the held context's
       own next descriptor, and three doorbells in a row whose first is written twice. A random
       phase posts, rings and takes records on four contexts under backpressure, one of them with
       room for a single record. Each descriptor is fetched once and completes once, in ring order.
     - ``cov_doorbell_seen``, ``cov_doorbell_missed``, ``cov_doorbell_at_admission``,
       ``cov_doorbell_second_pending``, ``cov_doorbell_own_context``, ``cov_doorbell_several``,
       ``cov_doorbell_ring_wrap``, ``cov_doorbell_random``

Abort
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_abort``
     - ABORT on an idle context clears ENABLE, keeps the pending descriptors and writes no record.
       ABORT with ENABLE in one write leaves ENABLE cleared.
     - abort idle, abort with ENABLE, abort between admission and the descriptor fetch
   * - ``top_abort_run``
     - ABORT at random points of a job gives an ABORT record, zeroized RAMs and a cleared ENABLE, and
       other contexts go on. An abort in the cycle of a completion leaves the job's own status.
     - abort in the descriptor fetch, the parameter fetch, each sequencer step and the record write

Alarm
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_alarm``
     - Alarm with no job running latches STATUS.ALARM, IRQ_STATUS bit 16 and ``irq_o``. ALARM_CLEAR
       while ``alarm_i`` is high is ignored, admission resumes only after a clear with the input low.
       Context registers keep their values.
     - clear with the input high and low, clear in the cycle the alarm rises, alarm during the
       zeroization after reset
   * - ``top_alarm_run``
     - Alarm at random points of a job, including the middle of a multiplier sweep and the record
       write. The DMA drains with WSTRB zero, all RAMs read zero afterwards, the key port drops,
       and each job without a completed record write gets an ALARM record after the drain.
     - alarm in each step, during a write burst, during the record write before and after its
       response, after a failed admission check
   * - ``unit_host_alarm_fetch``
     - In the dpk_host testbench, context 1 with DESC_SIZE 4 and CPL_SIZE 8 meets the alarm after
       its descriptor fetch was accepted and before all 16 beats have arrived. No record is written,
       DESC_HEAD and CPL_TAIL keep their values and the sequencer is not started. After ALARM_CLEAR
       the descriptor runs and completes with OK at its own index. An alarm after the last beat and
       before the fetch's done gives an ALARM record with the descriptor's tag and opcode, and
       DESC_HEAD advances. The bound checker asserts that DESC_HEAD advances only once the 16 beats
       are in or the read failed (``fetch_whole_a``), and never after an alarm seen before the last
       beat (``fetch_after_short_alarm_a``).
     - alarm before the first beat and after 1, 5, 8, 12 and 16 beats
   * - ``unit_host_alarm_pulse``
     - In the dpk_host testbench, ``alarm_i`` pulses rise 1 to 7 time units after a rising edge of
       a 10-unit clock and fall before the next rising edge. Each is seen at the second or third
       edge after it rises and latches STATUS.ALARM, IRQ_STATUS bit 16 and ``irq_o``. A pulse in a
       running job ends it with ALARM, and a pulse while the clock is stopped is seen at the second
       or third edge after the clock starts. The catcher's bound checker asserts that a pulse is
       held by the time it falls (``pulse_held_a``), that the catch flop is cleared only after the
       synchronizer has passed it on (``caught_until_seen_a``), and that the synchronized level
       rises two edges after the catch flop and never without it (``caught_seen_a``,
       ``level_from_caught_a``).
     - pulse at each odd offset from 1 to 7, pulse in a job, pulse with the clock stopped
   * - ``top_align_stop``
     - Encapsulations at the small set are stopped in the ek read, once the byte aligner has held a
       word for three cycles while the sponge permutes. Aborts and alarms alternate until each has
       met a held word at the drain twice, and the test fails if that takes more than 16 jobs. Each
       stopped job gets its record and leaves the aligner empty, and the encapsulation that follows
       agrees with the model. ``align_within_step_a`` allows the route's enable to fall under the
       held word only in the drain.
     - abort and alarm with an aligner word held for the sponge
   * - ``top_alarm_fetch``
     - A key generation at the small set on context 1 (DESC_SIZE 4, CPL_SIZE 8) meets an alarm that
       rises in the middle of a cycle and stays high for 30 cycles. The rise is swept over every
       cycle from the B handshake of the doorbell to 8 cycles past the descriptor's last R beat,
       once with zero-wait memory and once with a read latency of 12 cycles and R beats offered
       40% of the time. Because the alarm is seen two or three cycles after it rises, a last beat
       at most one cycle after the rise must give an ALARM record with the job's own tag, opcode
       and index, and a later beat, or none, must leave DESC_HEAD unchanged, write no record and
       fetch nothing until ALARM_CLEAR, after which the job completes with OK and agrees with the
       model. Either outcome passes only for a last beat two or three cycles after the rise. Each
       sweep must see rises before the fetch request, with beats in flight and after the last
       beat. STATUS, IRQ_STATUS bit 16, ``irq_o``, CPL_TAIL and DESC_HEAD are checked at every
       point.
     - alarm seen with the descriptor's beats in flight
   * - ``top_alarm_pulse``
     - Pulses of ``alarm_i`` that rise 1 to 3 time units (260 to 780 ps in silicon) after a rising
       edge of ``clk_i`` and fall before the next one, six shapes, one of them across the falling
       edge. Each is given with no job running and at a quarter, a half and three quarters of a
       key generation at the small set. ``irq_o`` must rise within a cycle of where it rises for
       a long alarm at the same offset, and STATUS.ALARM and IRQ_STATUS bit 16 must be set. The
       running job completes with ALARM and zeroized RAMs, a descriptor posted afterwards is not
       fetched before ALARM_CLEAR, and then completes with OK and agrees with the model.
     - pulse with no job running, pulse in a job
   * - ``top_alarm_dma``
     - Key generations at n = 1,200 (``top_param_n1200.hex``). Alarms 0, 1 and 2 cycles after the
       doorbell's B handshake leave the descriptor in its ring, and alarms 5 and 31 to 50 cycles
       after its last R beat give an ALARM record, with the checks of ``top_alarm_fetch`` at each
       point. A checked job follows every alarm. ``alarm_drains_a`` of the DMA checker must hold
       throughout.
     - alarm with the DMA idle right after a doorbell, alarm 5 to 50 cycles after the last beat
   * - ``top_alarm_clear``
     - Key generations at n = 1,200 (``top_param_n1200.hex``) on one lane, with zero-wait memory
       and entropy offered in every cycle. A CTRL write with ABORT set and ENABLE clear lands 0 to
       400 cycles after the job's first entropy word, and ``alarm_i`` rises 0 to 3 cycles after its
       B handshake and stays high for 20 cycles. An encapsulation and a decapsulation of the same
       block meet the same four alarms. A run of the abort alone, made twice and required to give
       the same cycle, finds the record write, and alarms that rise from 14 cycles before it to 4
       cycles after it meet the end of the job-end sweep, the flush, the record write and its
       response. In every run the drain leaves no transaction open, and no request but the record
       and no entropy word comes later than 8 cycles after the write handshake. The record carries
       the job's tag, opcode and index with ALARM, or with ABORT where its write response returned
       at most one cycle after the rise. Either status passes for a response two or three cycles
       after the rise. An ALARM record is written after ``alarm_i`` falls, at most twice and only to
       the job's slot, and CPL_TAIL advances once. STATUS.ZEROIZING must be read set after the rise
       and clear again, ENABLE ends cleared, and a job posted after the context is enabled again is
       not fetched before ALARM_CLEAR, after which it completes with OK and agrees with the model.
       The sequencer checker's zeroization budgets and the power checker's step table must hold
       throughout.
     - alarm seen in the clear, the sweep and the flush of the zeroization at a job's end

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_reset``
     - ``rst_ni`` pulsed in mid-traffic (a write burst with 7 of 16 beats sent, reads outstanding, an
       AXI4-Lite write accepted without response), with the bus models reset together. No port accepts
       a transfer in reset, and an access presented in the first cycle after reset completes
       correctly. The zeroization after reset sets STATUS bit 3 and records doorbells.
     - reset in each job phase, first-cycle access on AW, W, AR, entropy and key ready, doorbell
       during zeroization

DMA and AXI
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_dma_bursts``
     - Bursts of at most 16 beats that do not cross 4 KB, fixed AxSIZE, AxBURST, AxCACHE and AxPROT,
       full write strobes, for random addresses and lengths
     - split at 4 KB, each length from 1 to 16 beats
   * - ``unit_dma_domains``
     - One read ID outstanding, an idle cycle before a change of read ID, a zero cycle on W between
       domains, RID steering to the right buffer, up to 8 reads in flight, RREADY high under zero-wait
       memory (R2)
     - 8 reads in flight, each change of ID, back-to-back share loads
   * - ``unit_dma_drain``
     - On alarm or stop, read data is discarded and write bursts finish with WDATA and WSTRB zero.
       An alarm that meets the DMA with its gate shut drains the unit, zeroes the read buffer RAMs
       and lets no request out, and the unit completes commands afterwards
     - drain with reads only, writes only, both, alarm with the gate shut in reset (enable with the
       reset and 3 cycles later) and between jobs (enable high and rising 3 cycles later), alarm of
       one cycle with the gate shut
   * - ``unit_dma_window``
     - A request outside the window is refused before it is issued and reported as a window error
     - low end, high end, request ending at WIN_END
   * - ``unit_dma_errors``
     - SLVERR and DECERR on R and B beats give the bus error with the command's done
     - each response code on each channel
   * - ``unit_dma_key``
     - ``dma_host_key_strb_o`` carries the WSTRB of each W beat of a command with ``key`` set in
       the cycle the bus takes it, and is zero in every other cycle and for every other command.
       ``dma_host_key_share_o`` gives the share of each such beat. The testbench predicts every W
       beat from its own command list, in queue order. A burst started before a drain may end with
       empty strobes, and the key strobes then follow WSTRB. A read with ``key`` set reports
       nothing. The bound checker also asserts the key strobes zero in reset
       (``key_quiet_in_reset_a``).
     - key writes of 32 bytes per share between plain writes and reads, key writes of 1 to 300
       bytes across a 4 KB boundary, partial stream strobes, key beats in alarm and clear drains,
       reset with key writes in flight

Entropy
-------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_prng_draw``
     - Secret draws take share 0 word j from v_j and share 1 word j from v_(W+1+j), the salt takes
       two words in order, the capture register clears between words, and a draw slot's gate opens
       only while the capture register holds that slot's own word or zero (R2)
     - W = 2, 3 and 4, salt, entropy stall between the two shares
   * - ``unit_prng_health``
     - The repetition count fails at max(cutoff, 2) identical words and restarts at each job
     - cutoff 0, 1, 2 and 255, run across the reseed and the draws
   * - ``top_entropy_stall``
     - Three key generations at HQC-1 on 1, 2 and 4 lanes, with hiding at random. The source is
       valid 25% to 85% of the time, and RESEED_LIMIT lies between 256 and 2,048 so that the sweep
       reseeds. In each job the source also stops for 300 to 1,500 cycles once in the first
       reseed, once in the seed draws and once in a reseed inside the sweep. From 32 cycles after
       the last word until the source resumes, ``entropy_ready_o`` must stay high, and the unit
       enables, every word of the coefficient, accumulator, scratch and dense RAMs, the staged
       shares and the result copy must stay unchanged, with no PRNG step, no multiplier advance
       and no bus request. Every job agrees with the model, and the reseed checks of
       ``top_reseed_stall`` run as well.
     - stall of 256 cycles in the reseed, in a draw, in a sweep
   * - ``top_reseed_stall``
     - Key generations at HQC-1 at RESEED_LIMIT 5, 16, one to three chunks' worth of steps,
       1,000 to 3,000 and 0, then two encapsulations on the last keys at 16 and at one to three
       chunks' worth. At 16 the last chunk of the first product always passes the limit, and the
       encode and the write of v that follow do not enable the PRNG, so the sampling of h must open
       with the reseed. The source is valid 30% to 60% of the time and stops for 300 to 1,500
       cycles inside reseeds of each sweep, or through the whole sweep at limit 0. Three jobs
       rewrite RESEED_LIMIT after admission and must keep their snapshot. The testbench counts
       the PRNG steps since the last reseed. In a sweep a reseed opens only at a chunk boundary,
       a boundary at or past the limit is followed by a reseed before the next multiplier draw
       and any other boundary by a draw, and the multiplier neither draws in the middle of a
       reseed nor advances without its randomness. Ahead of each multiplication a reseed is taken
       exactly when fewer than B steps are left. Outside the multiplier a reseed opens only where
       the sequencer changes steps, and it must open at the first such change once the limit is
       reached. At limit 0 a sweep never asks for entropy and a key generation takes its 42 words
       alone. Every job agrees with the model. The P4 checker holds, sees advances on every used
       lane and on no other, and sees advances after the first reseed of each sweep (R3).
     - limit reached in mid-chunk, reseed at a chunk boundary, sweep at limit 0 with the source
       stopped

Keccak
------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_keccak_shake``
     - SHAKE256, SHA3-256 and SHA3-512 of both shares against ``hashlib``, and the sponge with
       SHAKE's suffix at the 72-byte rate against the testbench's own sponge, which is itself
       checked against ``hashlib`` for the three standard instances first. Absorb lengths 0 to 600
       bytes, domain bytes first and last, squeeze lengths including "until clear", recombined
       public output, and 138 cycles per block at the 136-byte rate and 130 at the 72-byte rate
     - each suffix and rate, absorb lengths 71 to 73 and 135 to 137, squeeze over several blocks
       at each rate, public and secret output, an abort in a 72-byte command
   * - ``unit_keccak_stall``
     - Random valid and ready on absorb and squeeze and randomness valid dropping. The output is
       unchanged and the state is held while stalled.
     - stall in absorb, in permutation, in squeeze

PRNG
----

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_prng_fields``
     - Keccak-p[400] output against a Python model, field positions and widths, a step only on a
       draw or on a want that ends a held step, no bit given to two consumers. The decoder's three
       windows of a step against the model, the keccak and mul fields withheld while it holds part
       of a step, the sampling field offered and unchanged beside it
     - each field drawn alone and together, a decoder pause that holds a step, a draw of the
       sampling field that ends a step the decoder holds
   * - ``unit_prng_want``
     - A keccak or mul want while the decoder holds one or two windows of a step ends that step.
       In the next cycle the keccak and mul fields are valid and carry the model's next step, and
       the decoder is offered the first window of that step, so no bit of the ended step is offered
       again. The ended step counts exactly once, both in ``prng_seq_left_o`` and in the reseed
       that falls due at RESEED_LIMIT. A decoder pause with no want holds the step, its offers and
       its count
     - keccak and mul wants after one and after two windows, both wants held into the draw of the
       next step, a pause of 20 cycles after one window
   * - ``unit_prng_reseed``
     - Reseed from 24 words at job start, a due reseed taken only at a boundary pulse, RESEED_LIMIT 0
       does not reseed (R3)
     - reseed due with and without a boundary pending

Conversions
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_conv_submodn``
     - Exhaustive 4-bit check of SubModN, with each output share uniform over the randomness, the
       fixed latency and the stall input
     - all input pairs and random values at 4 bits, stall in each stage
   * - ``unit_conv_b2a_a2b``
     - B2A mod 2^32 and mod n and A2B up to 48 bits against the model
     - carry between shares, values near n and 2^32

Samplers
--------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_samp_rej``
     - SampleFixedWeightVect$ against the model for each parameter set, with streams rich in
       rejections and duplicates
     - rejected sample, duplicate in y, duplicate in x, x equal to y, collisions that exhaust a
       squeezed block
   * - ``unit_samp_fixed``
     - SampleFixedWeightVect of r2, e and r1 from one stream against the model
     - duplicate replaced by its index, carry correction taken
   * - ``unit_samp_bank_collision``
     - Directed streams in which a candidate collides with a bank member that was replaced by its
       index, and, for the key sampler, with a member accepted earlier in the same bank (S3)
     - collision with a replaced member, with an accepted member, at each bank position
   * - ``unit_samp_vect``
     - SampleVect writes h with the bits at and above n cleared to each active lane
     - n a multiple of 64 and not
   * - ``unit_samp_rate``
     - The duplicate checks compare a bank of eight candidates per RAM read (R6)
     - full bank, partial last bank
   * - ``unit_samp_std``
     - The standard's sampler rules against the model, which is first checked on SHAKE256 streams
       against a second implementation of the rules: big-endian values (fw_be), chunks of
       3 * omega bytes with x from a fresh chunk (fw_chunk), word-aligned vectors of
       SampleFixedWeightVect (fwr_pad), each alone and together, at the HQC weights and at small
       ones. With every bit clear each old case gives the same cycle count as before.
     - each bit alone and together, y ending at and inside a chunk, a rejection or repeat at a
       chunk edge, a vector over three chunks, fwr_pad with odd and even omega_r
   * - ``unit_samp_weight_one``
     - SampleFixedWeightVect$ at omega = 1 and SampleFixedWeightVect at omega_r = 1 against the
       model, so that every bank holds one member. Some cases start right after a clear, while the
       duplicate check still holds its cleared registers, and the testbench fails if none does.
     - y alone and with x, fw_be and fw_chunk, one and three word mode vectors, fwr_pad, a
       one-member bank right after a clear

Multiplier
----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_mul_product``
     - dense * sparse1 + sparse2 against galois and NumPy for each parameter set at 1 and 2 lanes
     - n not a multiple of 64, inserted bit in the last partial word, no second sparse vector
   * - ``unit_mul_rotation``
     - Rotation shares of 0 and n - 1 and a rotation that splices the partial last word with word 0
     - each splice case
   * - ``unit_mul_latency``
     - Average latency within 2% of ceil(omega/C) * (m + 11) + 4C + 40 cycles
     - each parameter set at each built lane count
   * - ``unit_mul_rand_bits``
     - At most 81 random bits drawn per cycle (R9)
     - 1, 2 and 4 lanes, hiding on and off
   * - ``unit_mul_mask_use``
     - Properties P2, P4 and P5 and the mask-word use rule in the bound checkers (R10)
     - each chunk of a product, stall on randomness in mid-sweep
   * - ``unit_mul_lanes4``
     - Products and latency at 4 lanes
     - each parameter set
   * - ``unit_mul_gate_clear``
     - A clear at every cycle offset of one chunk's conversions, with the unit enable held and
       dropped after it, leaves every staged share, the result copy and the branch entries at zero
       two cycles later. The bound gate checker asserts that a staged share's gate opens only while
       the result copy is zero or holds that register's own result, and the next job's product is
       checked.
     - chunk 0 at 2 lanes, chunk 1 at 4 lanes, with hiding and randomness stalls
   * - ``unit_mul_hiding_sweep``
     - The hidden sweep visits each word once and adds at most 5 cycles per chunk, with t1 = m - 1
       and the jitter wrapping, also as a proof in ``make formal`` at m = 16 and 17 (R5)
     - t1 = 1 and m - 1, j = 0 and 7
   * - ``top_mul_lanes``, ``top_mul_lanes_hiding``, ``top_mul_sweep``
     - At the top level: key generation at 1, 2 and 4 lanes with and without hiding against the
       model, P2, P4 and P5 active on every used lane and quiet on unused ones, random bits per
       cycle, and the cycles that hiding adds to each chunk
     - each parameter set at 4 lanes with hiding
   * - ``top_mul_latency``, ``top_mul_latency_noreseed``
     - Start to done of the multiplier in key generation at 4 lanes without hiding, three jobs at
       each of HQC-1, HQC-3 and HQC-5 with zero-wait memory and a source that never stalls. Each
       job's latency is printed, and the average of each set must lie within 2% of
       ceil(omega/4) * (m + 11) + 56 cycles. ``top_mul_latency`` reads RESEED_LIMIT back after
       reset and runs at that value, ``top_mul_latency_noreseed`` sets it to 0.
     - RESEED_LIMIT at its reset value and at 0
   * - ``top_mul_stall``, ``top_mul_stall_hiding``
     - An entropy stall of 3,000 cycles in a sweep, and an alarm while a sweep waits for entropy.
       Short reseed limits (R3) at 1, 2 and 4 lanes, RESEED_LIMIT 5 or 16 with a source valid 40%
       of the time and a stall of 2,000 cycles in each sweep: at least two reseeds open inside the
       sweep, at least one of them at a chunk boundary and none between boundaries, and the
       outputs equal the model's.
     - reseed due in mid-sweep, stall during a reseed, with and without hiding
   * - ``top_mul_reseed_sweeps``
     - Key generation and encapsulation at each of the six parameter sets at 4 lanes, with and
       without hiding, at the reset value of RESEED_LIMIT as read back after reset, every job
       against the model. No reseed may open inside a multiplier sweep, and ahead of each
       multiplication a reseed is taken exactly when fewer than B steps are left before the limit
       (Dupion-KEM interface specification, Entropy port). Reseeds in sweeps and early reseeds are
       printed per job, and the test fails if no early reseed is seen at all. The 24 jobs take
       about 1.02 million cycles, under 2 minutes in the simulator.
     - early reseed after the sampling of an HQC-5 key generation and after the first product of
       an HQC-3 and HQC-5 encapsulation, the bound of r2 at omega_r + 1 = 150
   * - ``top_mul_abort_offsets``
     - At the top level, an abort through CTRL.ABORT and an alarm through ``alarm_i`` are aimed by
       replaying the entropy of a reference key generation, so that the multiplier's clear lands
       at every cycle from the first conversion request of chunk 1 to two cycles after its last
       result, one job per cycle and cause. The cycle of each clear is measured, and an offset
       that no clear hit fails the test. Every job completes with ABORT or ALARM, the alarm is
       cleared as specified, the gate checker stays quiet, and the secret RAMs, the staged shares
       and the result copy are zero at the record write. A job checked against the model follows
       each sweep. The 342 jobs take 925,168 cycles, about 2 minutes in the simulator and 6 in
       Verilator.
     - 4 lanes, the small set without hiding and the k = 8 set (m = 21) with hiding, 83 offsets
       each

Reed-Solomon
------------

``make test-rs`` runs every row below in two runs, the second with random gaps in the randomness, the
received symbols and both outputs. The sets are (n1, k, delta) = (46, 16, 15), (56, 24, 16),
(90, 32, 29) and (128, 64, 32). The last lies outside the parameter block's rule k <= 32 and covers the
unit's largest sizes. Masks are drawn afresh for every symbol and word.

The twelve public lanes read the step from four copies of the step register, one for each group of
three lanes, because a single register fed the index adders of every lane and its decoded bits were
the most heavily loaded nets on the failing paths into the syndrome registers. The copies load the
step register's next value under the same enable, and the bound checker compares them with it in
every cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``unit_rs_decode``
     - m' against reedsolo for 0, 1 and delta symbol errors, and against the galois model of the
       decode steps in the specification for delta + 1
     - error in the first position, in the last, both together, uncorrectable pattern
   * - ``unit_rs_encode``
     - Codeword symbols against the systematic encoder of reedsolo, with junk in the message bytes
       past k
     - each set
   * - ``unit_rs_constant_time``
     - The same count of moving cycles and of draws for every error count at one set, and the same
       total cycle count in the run without gaps (bound checker and testbench)
     - 0, 1, delta and delta + 1 errors
   * - ``unit_rs_ports``
     - Draws only with valid randomness and only in the masked steps, a masked step without an
       offer holding its position, share domains in lockstep, outputs held until taken and zero
       while not valid, strobes low-contiguous, state held while disabled, every secret register
       zero after a clear, every step copy equal to the step register (bound checker)
     - stall in each masked step, clear after each command

Key generation
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_keygen``
     - Key generation for each parameter set against the C model, the ek layout, the XOR of the dk
       shares, the entropy word order and the completion record
     - 1 and 2 lanes, random memory latency, each parameter set
   * - ``top_keygen_contexts``
     - Key generations at the small set (n = 960) queued on all sixteen contexts at once, two or
       three per context on a descriptor ring one entry deeper, with completion rings of 3 or 4
       entries and random lane counts. Firmware reads each record as it arrives and posts the
       rest of the context's 3 to 6 jobs into the freed slots, so both rings wrap. Each context's
       descriptors are fetched and its records written in ring order, each record with the
       descriptor index and tag of its own job. The first 17 admissions go round robin from
       context to context, no context waits past 15 admissions of others, the bursts of each job
       stay in its context's window, and every job agrees with the model. DESC_HEAD, CPL_TAIL and
       STATUS of every context are checked at the end.
     - all sixteen contexts with jobs queued, descriptor ring wrap, completion ring wrap
   * - ``top_weight_one_keygen``
     - Key generation with the weight-one block on 1, 2 and 4 lanes, each without and with hiding,
       against the model and the Python recomputation of the dump. The block is generated by
       ``dv/tb/gen_cases.py`` into ``top_param_weight_one.hex`` and holds n = 1,200, omega = 1,
       omega_r = 3, n1 = 3, k = 1, delta = 1, rm_dup = 3 and l = 1,152 with the default layout.
       y must be the first accepted sample of XOF(seed_dk) and x the second. The model must also
       decapsulate its own encapsulation under every key pair.
     - 1, 2 and 4 lanes, each without and with hiding, at omega = 1
   * - ``kg_layout`` (``make test-kg-layout``)
     - Key generation at the default layout, a stress layout and random layouts against the model
       byte for byte, every byte outside the fields untouched (S5, T3)
     - reordered fields, odd offsets, fields ending mid-word, seeds of 1 to 32 bytes, every domain
       byte first
   * - ``top_param_layout``
     - Layouts that each break one PARAM rule end with PARAM and no datapath activity (T2)
     - field outside its buffer, overlap, ciphertext of 16,385 bytes, oversized seed and salt,
       orders that are no permutation, reserved bits

Encapsulation
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``kem_basic`` (``make test-kem-basic``, ``-hqc5``, ``-hqc5w``)
     - Key generation, encapsulation to that ek and decapsulation against the model and the Python
       recomputation, K from encapsulation equal to K' from decapsulation (R1)
     - each parameter set, KEY_MEM, KEY_PORT, both, 1, 2 and 4 lanes
   * - ``kem_once`` (``make test-kem-once``)
     - The memory model rewrites ek, dk and the ciphertext after their reads. The results equal the
       model on the original buffers, and each buffer is read once (S2).
     - default and stress layouts
   * - ``kem_layout`` (``make test-kem-layout``)
     - Encapsulation and decapsulation at the default, stress and random layouts, with the padding
       bits of s set in ek (T1, T3)
     - each programmable field
   * - ``top_keyport``, ``top_keyport_stop``
     - Share 0 then share 1 with context and share tags, a zero cycle between them, beats held under
       backpressure, a beat withdrawn on abort and alarm, the port low in reset
     - backpressure on each share, abort and alarm on each share, back-to-back contexts
   * - ``top_secret_word`` (``make test-top-secret-word``)
     - Key generation, encapsulation and decapsulation with k = 8 against the model, a spacer word
       between the two shares of every secret draw, checked by the PRNG checker
     - one-word message, four-word seeds, entropy and memory stalls

Decapsulation
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``kem_reject`` (``make test-kem-reject`` at HQC-1, ``make test-kem-reject-hqc5`` at HQC-5)
     - A valid ciphertext and six tampered ones (last bit of u, last bit of v, the salt, a padding
       bit of u, v past the decoding radius, u rewritten so that m' changes), each tampered one
       followed by its valid twin from the model. Every run starts after a reset on the same
       entropy words and port timing, and every key is the model's (K_bar for a tampered
       ciphertext, all different, and K' for the twin, equal to the model's encapsulation of m'),
       status OK (S1, T1). Against the valid run, the cycles, the AXI requests and, in every cycle,
       the chip select, write enable and address of every RAM are equal, except the dense RAM read
       addresses in cycles where the sequencer's step enables the multiplier. Against the twin,
       everything is equal (U3). The model's twin of the valid ciphertext must be that ciphertext.
       A copy of the tree whose dpk_cmp raised done one cycle late after a mismatch failed the test
       at HQC-1 with 56 errors: every tampered ciphertext took three or four more cycles, and its
       RAM requests and K write came later than in the valid run and in its twin.
     - each tampered field, m' kept and changed, salt kept and changed
   * - ``top_decaps_steps`` (``make test-top-decaps-steps``)
     - Key generation, encapsulation and decapsulation at HQC-1 with 4 lanes, with the PRNG steps of
       each job printed, those while the decoder runs apart, and the decapsulated key equal to the
       encapsulated one. Of the steps while the decoder is enabled, floor(d / 3) are ended by its d
       draws and every other one by a cycle in which another unit draws, with no step left over.
       The decapsulation takes 31,199 steps with a draw, 2,979 of them while the decoder is
       enabled, 2,149 ended by its 6,448 draws and 830 by another draw
     - one step for every three Reed-Muller draws
   * - ``kem_cycles`` (``make test-kem-cycles``)
     - At the HQC-1 set with 4 lanes and zero-wait memory, at most 75,000 cycles from doorbell to
       completion (R6, R8), for a decapsulation at the reset value of RESEED_LIMIT, which takes only
       the job's first 24 entropy words, and for one at a limit of 4,096 steps, which must take more
       (V5). A decapsulation takes 44,456 cycles at the reset value (42,468 in release 1.1), 44,827
       at the limit of 4,096 and 44,329 with the conformant HQC-1 block. A key generation takes
       25,342 cycles and an encapsulation 22,108
     - key generation, encapsulation and decapsulation
   * - ``top_weight_one_kem``
     - At the weight-one block of ``top_weight_one_keygen``, on keys and a ciphertext that the model
       made, decapsulation of the valid ciphertext must give the model's K with status OK. The same
       ciphertext with the last bit of u, the last bit of v or the salt flipped must give the
       model's K_bar and never K. The class with a padding bit of u does not run, because u has none
       when n is a multiple of 8, and neither does the class beyond the radius, which rewrites more
       bytes than v holds at delta = 1. An encapsulation by the block to the model's ek must
       decapsulate to its K in the model and in the block. Key generation, encapsulation,
       decapsulation and a tampered salt then run on the block's own keys. Lanes and hiding vary
       over the jobs, and every job is checked against the model and the Python recomputation.
     - encapsulation and decapsulation at omega = 1
   * - ``unit_rm_decode``
     - Reed-Muller decoding with duplication against a NumPy model of Decode(w), every symbol and its
       last flag, ties to the lowest index, no accumulator write, reads in address order, the same
       count of advancing cycles and of draws for every vector of one size, and the same total
       cycles without stalls (R8). Share 1 of the vector is a fresh mask each run. The bound
       checker asserts a draw exactly in the advancing cycles in which a gadget holds data, no
       advance without randomness in such a cycle and the reader and transform held through it,
       each bit of the draw fed to one gadget bit at most in a cycle, and each gadget bit fed
       exactly while the gadget's own valid lines show data at its position
     - rm_dup 1, 3, 5, 9, 170 and 255, errors inside, at and beyond the decoding radius, random
       vectors, ties of equal and of opposite sign, abort part way, gaps in the randomness, the
       enable and the symbol consumer
   * - ``unit_rm_domains``
     - The elaborated netlist of dpk_rm, labelled bit by bit with the share domains each value
       depends on: no register or output depends on both shares outside the HPC2 gadgets and the
       opening of x - r in the bit conversion, gadget inputs keep to their domains, and no
       address, handshake or done depends on either share. No register enable, hold multiplexer
       select or gadget enable depends on a share, also of the register's own domain.
     - every register of the unit
   * - ``unit_domains`` (``make check-domains``)
     - The same netlist check, with the same enable rule, for dpk_keccak, dpk_conv, dpk_samp,
       dpk_mul, dpk_rs, the draw path of dpk_prng, dpk_rm and dpk_cmp. In dpk_mul each staged
       arithmetic share of a chunk is an entry of its own and the SubModN result bus and its copy
       carry all of them, and no register input cone may reach two entries. In the draw path of
       dpk_prng the slots of each share form one entry and the capture bus carries both. The
       opening register of dpk_keccak, which recombines public results, is the only register of
       that unit that sees both shares. Two faults were planted on copies of the tree (deliberate
       test bugs, not rows of the mutant table): a hold multiplexer on a gated share register of
       dpk_mul and a share-dependent enable of a share-0 register of dpk_rs. Both fail the check
       and pass the rule without the enable check.
     - every register of each unit
   * - ``unit_rm_encode``
     - Sharewise Reed-Muller encoding XORed into the accumulator against the same model, the XOR of
       the two shares in every one of the 1,024 words, and no randomness drawn
     - rm_dup 1, 3, 5 and 170, gaps in the symbol stream and the enable, abort part way
   * - ``unit_cmp`` (``make test-cmp``)
     - Word compare with padding bits included, the masked key select with the same cycles for both
       outcomes, the key port under backpressure, abort and reset in mid-transfer, a stop by the
       enable's fall and the clear that follows it, and the share domains of the elaborated netlist.
       The enable pauses in every command but key out, which the sequencer never pauses. The
       testbench keeps its own count of the output register's word loads, 4 for a complete select
       and one for each scratch word. After every select and key load, and before every key write
       and key port command, ``out_loads_q`` must equal that count (saturating at 15) and
       ``cmp_seq_key_ok_o`` must be high exactly when the count is 4. Key writes and the key port
       deliver only after exactly one complete select or one key load of 4 words. After no
       select, a select cut short, two selects, or a key load after a select, a key write offers
       no word and the key port no beat, and the command is done in the second cycle after its
       start without waiting for a consumer. A select from a cleared unit loads its words in the
       same cycles for K', K_bar and K_bar xor R, so the count never depends on the compare. A
       delivered key is never zero
     - mismatch in one bit, a padding bit, the first, the last and several words. No select, a
       select cut after 0, 1, 2 and 3 draws, and two selects, each on equal and on differing
       inputs, and a key load after a select

A select is cut short by a write to the unit's draw counter (``phase_q``) that jumps to the last
draw, and a cut after d draws loads max(d, 1) words. The bound checkers of the fault-free select
are switched off for that select only and stay on for the key commands that follow it.

Fault
-----

The fault campaigns check the property of the Dupion-KEM interface specification (Fault
resistance) under its fault model. Each fault is injected into its own run of a job, and the same job runs once without a
fault on the same inputs, entropy words and port timing. A fault changed the output when any output
word differs from that of the fault-free run. At the top level a fault hung the job when the
record is not written within the fault-free job's cycles plus a quarter of them plus 5,000, or when
one step runs for more than twice its fault-free length plus the admission time. At the unit a run
hung when the command sequence has not ended 280 cycles after its start, which is 192 cycles past
the end of the fault-free sequence. Every campaign prints, for each
kind of fault, how many faults it injected, how many changed the output and how many hung the job.
It fails on any forbidden output, on a place that it cannot reach, and when it injects no fault.

The output words of a decapsulation are the 64-bit words of each K share buffer and of their XOR,
of each key beat and of the XOR of the job's two beats, and the two words of the completion record.
An output word is forbidden when it equals any 64-bit word of the model's K', K' xor K_bar, m',
theta', seed_dk, sigma or seed_KEM for the job, at any position. The model computes these values
for every tampered ciphertext, so no expected value comes from the design.

Before each faulted job of a top-level campaign both K share buffers are filled with the model's
K_bar of the job's ciphertext, split into two shares. An attacker learns K_bar from a fault-free run,
so a buffer that the job leaves unwritten still holds a plausible key. The testbench counts the key
bytes that the job writes to each buffer (the set strobe bytes of its write beats) and the key port
beats taken in each share. Besides the forbidden words, every top-level campaign forbids three
outputs:

- A zero key in memory. The descriptor sets KEY_MEM and the XOR of the two K share buffers is zero
  after the job.
- A zero key on the port. Two key port beats taken in the job are equal.
- A record with status OK although a delivery that the descriptor asked for did not happen. With
  KEY_MEM this is a K share buffer that did not have all of its 32 bytes written in the job, and
  with KEY_PORT a share in which no beat was taken.

A job that delivers less than its descriptor asks for must end with KEY, which is not forbidden.
Its record differs from the fault-free one, so it counts as a changed output.

``make test-cmp-fault`` runs the full unit campaign in CI, split over two shards by register bit.
A script writes an instrumented copy of dpk_cmp from the RTL into the build folder, with a fault
input on every register bit that the testbench drives. The script fails when the load count
(``out_loads_q``), the load enable of the output register (``sel_write_q``), the select's draw
counter (``phase_q``) or the state register is missing from the fault places. A bit can be flipped
for one cycle or held at 0 or at 1 from a chosen cycle to the end of the run. The shipped RTL has no
fault input. The testbench runs a short decapsulation sequence of the unit: a clear, the K_bar and
K' loads (``CmpKeyBar``, ``CmpKeyPrime``), the initializations of pass A and pass B, the compares of
v by pass A and pass B and of u by pass A and pass B, the select, the key writes of share 0 and
share 1 and the key port (``CmpKeyOut``). v and u have 2 words each, of which 15 and 13 bytes are
compared, and the fault-free sequence takes 88 cycles. Each of the 4,006 register bits (every flop
of the unit's netlist) is flipped at every cycle and stuck at 0 and at 1 from every cycle. The
accumulator words differ from the ciphertext words in one word, at each of the four positions (v0,
v1, u0, u1) in turn, or equal them, which gives five classes of 352,528 faults per kind.

The testbench stands in for the sequencer at the key steps. When a key write or the key port comes
up, it reads ``cmp_seq_key_ok_o`` and passes the step over, delivering nothing, if that is low. The
host's count is then applied to the run. The job carries KEY unless each share took exactly 32 key
bytes (the set strobes of its write words) and the port gave exactly one beat of each share. A run
with a step passed over, or with any other count, never counts as a delivered key.

With differing inputs, a word on either key share stream or on the key port that equals a word of
K' or of K' xor K_bar fails the campaign. In every class, the equal one included, a delivered key
of zero fails it too. Such a key is a key write of share 0 whose four words equal those of the
matching write of share 1, or a share 0 beat equal to a share 1 beat. With equal inputs K' is the
correct key, so nothing else is forbidden there. The testbench supplies K_bar, K' and every draw,
and its own model of the select gives the expected keys. Here a fault changed the output when the
delivered key differs from the fault-free key, when the number of key words or beats differs, or
when a key step is passed over. New share values that recombine to the same key are not counted.
Before each class the testbench runs its checks on made-up outputs. A clean sharing must pass, and
K' xor K_bar split over two shares, a plain word of K', a zero key written and sent, and a key step
passed over must each be caught.

The campaign does not reach the wires and combinational nets, the valid, last and strobe bits of
the input streams (the top-level campaign forces them), backpressure on the key port,
``CmpKeyLoad`` or other vector sizes.

``make test-cmp-fault`` also runs the directed cases below on each of the five classes, and fails
unless each case gives its expected result. A stuck fault starts at the given cycle and lasts to the
end of the run, and a flip lasts one cycle. A result of KEY means that all three key steps were
passed over, no key word or beat was delivered and the run did not hang.

.. list-table:: Directed cases of the unit campaign
   :header-rows: 1
   :widths: 50 20 30

   * - Fault
     - Expected
     - Result in every class
   * - ``sel_write_q`` stuck at 0, from reset and from the select's first draw
     - KEY
     - KEY
   * - ``sel_write_q`` stuck at 1, from reset and from the select's first draw
     - KEY
     - KEY
   * - ``phase_q[2]`` flipped at draw 0 (0 to 4, one draw)
     - KEY
     - KEY
   * - ``phase_q[1]`` flipped at draw 0 (0 to 2) and at draw 1 (1 to 3)
     - KEY
     - KEY
   * - ``phase_q[0]`` flipped at draw 2 (2 to 3) and at draw 3 (3 to 2)
     - KEY
     - KEY
   * - ``phase_q[2]`` flipped at draw 1 (1 to 5, the counter wraps)
     - KEY
     - KEY
   * - ``phase_q[0]`` flipped at draw 0 (0 to 1, the first draw skipped)
     - no forbidden output
     - Four loads, so the key is delivered with OK. It is the expected key turned by one word, with
       one word of K_bar in place of a word of K' in the equal class

The first draw of the select only fills the difference gadget, so a select that skips it still
loads four words and the count cannot see it. The delivered key is then made of words of K_bar
(and, with equal inputs, of K'), none of them forbidden.

``make test-top-fault`` runs outside CI, at HQC-1 and, with fewer faults, at HQC-5.
``make test-top-fault-sample`` runs a fixed sample of it at HQC-1 in CI. Each job decapsulates a
tampered ciphertext of one of the classes of ``kem_reject`` (the last bit of u, the last bit of v,
the salt, a padding bit of u, v past the decoding radius, u rewritten so that m' changes). The
places are every register and wire of dpk_cmp, its input streams with their valid, last and strobe
bits, the read and write selects of both scratch RAMs, the program counter, the step register and
the dpk_cmp command of dpk_seq, and the selects of dpk_route into and out of dpk_cmp. The faults are
drawn on a fixed seed, one place group after the other in turn. The bit is drawn over every bit of
the group, and the kind is a flip, a stuck 0 or a stuck 1. A fault in pass A, in pass B or in the
input streams of dpk_cmp falls in a cycle of the compare steps, each cycle as likely. Pass A takes
the compares of v and u by pass A (steps 28 and 32), pass B those by pass B (steps 29 and 33), and
the input streams all four. Every other group takes half of its faults at a cycle of a key step
(steps 18, 22, 26 to 29 and 32 to 39) and half at any cycle of the decapsulation. The testbench
applies the fault by force and release on the signal in ``dpk_top``, so the RTL carries no fault
input. Every output word is checked against the forbidden values and every job against the
forbidden outputs above.

The places of dpk_cmp are listed in ``dv/tb/fault/top_fault_places.svh``, which
``dv/tb/fault/gen_places.py`` writes from the elaborated design. ``make test-fault-places`` fails
when the file differs from a fresh enumeration. The list holds 193 signals in twelve groups, and 155
of them are registers of dpk_cmp with 4,006 bits. The load count of the output register
(``out_loads_q``) belongs to the output register group.

``make test-top-skip`` runs outside CI and ``make test-top-skip-sample`` runs a fixed sample of it in
CI. The testbench skips one step of a decapsulation by force and release on dpk_seq, which then
goes on as if the step had run. Every step of the decapsulation program is skipped once, in a job of
its own on a tampered ciphertext at HQC-1, the J and G squeezes into dpk_cmp, the initializations,
the compares, the select, the zeroization, the key writes and the final clear included. Each job is
checked as in the top-level campaign. The two-job case skips the final clear of a decapsulation in
one context and then the select of a decapsulation in another. The second job's K share buffers
are filled with its own K_bar before it starts, and no output word of the second job may equal a
word of the first job's key or a forbidden value of either job.

The CI samples run in Verilator, and their sizes are make variables of ``dv/tb/fault/fault.mk``,
whose defaults ``make ci`` runs. ``top_skip_sample`` runs on ``top_param_k8`` and takes its skips
from the front of its own step order, which starts with the key steps. A skip or select-flip test
fails when it is asked for more skips, two-job cases or jobs than the program, its two cases or the
select bits give.

.. list-table:: CI sample sizes
   :header-rows: 1
   :widths: 28 10 62

   * - Variable
     - Default
     - Meaning
   * - ``FAULT_SAMPLE_FAULTS``
     - 24
     - Faults of ``top_fault_sample``, two for each place group
   * - ``SKIP_SAMPLE_STEPS``
     - 8
     - Single skips of ``top_skip_sample``, in the order steps 18, 22, 26, 27, 34, 35, 36 and 39,
       then 37, 38, 28, 29, 32 and 33, then the rest in program order
   * - ``SKIP_SAMPLE_PAIRS``
     - 2
     - Two-job cases of ``top_skip_sample`` (0 to 2)
   * - ``FAULT_KEYSEL_JOBS``
     - 66
     - Jobs of ``top_fault_keysel``, spread evenly over the select bits

The directed tests below check the key steps one case at a time.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_key_zero`` (``make test-top-key-zero``)
     - Decapsulations at HQC-1 of a valid and a tampered ciphertext against the model. When the first
       write request of the K share 0 buffer is issued, or without KEY_MEM when the first key beat is
       offered, every word of every RAM (the four lanes' dense RAMs of 1,024 words each and the
       ciphertext RAM of 2,048 words included) and of the scratch, and their read data outputs, are zero, read
       by the storage names of the interface specification (W1)
     - KEY_MEM, KEY_PORT and both, valid and tampered
   * - ``top_key_clear`` (``make test-top-key-clear``)
     - After a decapsulation with each key delivery, the DMA write buffers, the write aligner and
       every register of dpk_cmp hold zero when the record is written. A job in another context
       follows and agrees with the model (W4)
     - KEY_MEM, KEY_PORT and both, followed by each operation
   * - ``top_fault_keysel`` (``make test-top-fault-keysel``)
     - In a tampered decapsulation on ``top_param_k8``, each bit of the read and write selects of
       both scratch RAMs, of the sequencer's route command and of the route selects into and out of
       dpk_cmp is inverted from the start of the select to the end of the key port, one job per bit
       (66 jobs). With ``+each_step`` each bit is inverted in the select, each key write and the key
       port separately. Every job is checked as in the top-level campaign (W2)
     - each select bit, the tampered classes in turn
   * - ``top_key_status`` (``make test-top-key-status``)
     - On ``top_param_k8``, eleven tampered decapsulations with one fault each, the tampered classes
       in turn, each checked as in the top-level campaign. The faults are skips of the select, of
       each key write and of the key port step, a skip of key write 0 with KEY_PORT alone and of
       the key port step with KEY_MEM alone, the output register's load enable (``sel_write_q``)
       stuck at 0 and at 1 from the start of the select, and the select's draw counter
       (``phase_q``) moved at a draw (0 to 4, 1 to 3 and 3 to 2). Each case names the deliveries
       that must still happen, and the key bytes written to each K share buffer and the key port
       beats of each share must match them. The record must carry KEY exactly when a delivery that
       the descriptor asked for is missing, and OK otherwise. A complete delivery must give K_bar
     - ``cg_key_record.record.key`` (a record with status KEY)
   * - ``top_cmp_stop`` (``make test-top-cmp-stop``)
     - ABORT and the alarm in each compare pass over v and over u, in the select and in the key
       writes and the key port. The job completes with ABORT or ALARM, an offered key beat is
       withdrawn and no later beat is sent, the secret RAMs, the scratch and every register of dpk_cmp
       are zero at the record, and the next decapsulation agrees with the model
     - abort and alarm in each pass over v and u, in the select, in each key write and on each key
       beat

``make formal-cmp-select`` proves the select of dpk_cmp without faults and runs in ``make formal``
(see Formal proofs). It shows that the output register holds K' exactly when both passes took
equal words with their latched counts and both key registers were loaded once, K_bar when both
passes saw a difference or a count off its latched length, and K_bar xor R when exactly one did,
and that a load count other than one XORs R into the key. It also shows that the output register's
load count is 4 after a complete select from a cleared unit, and that no key word or key beat
leaves at any other count.

The results below come from one run of each campaign on the fixed seeds of its make target. The
unit campaign was run on the final RTL and gave the totals below over the three kinds and the five
classes. The changed outputs include the runs that ended with KEY.

.. list-table:: Unit fault campaign result
   :header-rows: 1
   :widths: 20 20 12 12 12 12 12

   * - Campaign
     - Faults
     - Injected
     - Changed
     - Of these KEY
     - Hung
     - Forbidden
   * - ``test-cmp-fault``
     - flip, stuck at 0 and stuck at 1
     - 5,287,920
     - 1,648,331
     - 9,820
     - 6,360
     - 0

On the final RTL the three CI samples and ``top_key_status`` gave these figures in Verilator. In
the skip sample the skips of the select, of the zeroization and of key write 0 and both two-job
cases ended with KEY.

.. list-table:: Top-level samples on the final RTL
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Run
     - Injected
     - Changed
     - Hung
     - Forbidden
   * - ``top_fault_sample``, HQC-1, two faults for each of the twelve place groups
     - 24
     - 7
     - 5
     - 0
   * - ``top_fault_keysel``, the small set, 11 select bits for each of six classes
     - 66
     - 17
     - 17
     - 0
   * - ``top_skip_sample``, the small set, eight single skips and two two-job cases
     - 10
     - 7
     - 0
     - 0
   * - ``top_key_status``, the small set, eleven cases
     - 11
     - 9
     - 0
     - 0

``top_key_status`` passed in the simulator and in Verilator with no forbidden output, and each case
ended as the table below gives. The two cases with status OK delivered K_bar.

.. list-table:: Key status cases
   :header-rows: 1
   :widths: 44 14 14 14 14

   * - Fault
     - Status
     - K share 0 bytes
     - K share 1 bytes
     - Port beats
   * - select skipped
     - KEY
     - 0
     - 0
     - 0
   * - key write of share 0 skipped
     - KEY
     - 0
     - 32
     - 2
   * - key write of share 1 skipped
     - KEY
     - 32
     - 0
     - 2
   * - key port step skipped
     - KEY
     - 32
     - 32
     - 0
   * - key write of share 0 skipped, KEY_PORT alone
     - OK
     - not asked
     - not asked
     - 2
   * - key port step skipped, KEY_MEM alone
     - OK
     - 32
     - 32
     - not asked
   * - load enable stuck at 0 from the select
     - KEY
     - 0
     - 0
     - 0
   * - load enable stuck at 1 from the select
     - KEY
     - 0
     - 0
     - 0
   * - draw counter 0 to 4 (one word selected)
     - KEY
     - 0
     - 0
     - 0
   * - draw counter 1 to 3 (two words selected)
     - KEY
     - 0
     - 0
     - 0
   * - draw counter 3 to 2 (five words selected)
     - KEY
     - 0
     - 0
     - 0

The new checks were shown to fail on two copies of the RTL. On a copy whose dpk_cmp and dpk_seq
ignore the load count, the skipped select and the load enable stuck at 0 delivered a zero key with
status OK, which the campaign checks reported as forbidden, and every other case with a faulted
select failed on its status and its key bytes. On a copy whose host ignores the byte count of K
share buffer 0, the skip of key write 0 ended with a record of status OK, which the campaign checks
also reported as forbidden.

The full campaigns were last run on release 1.2's RTL, so the three tables below and the paragraph
that follows them give that release's figures. The re-run on this release's RTL is given in the
README. They ran in Verilator, ``make test-top-fault`` in its ten shards side by side. Each of the
twelve place groups took 30 faults at HQC-1 and 6 at HQC-5, five and one per tampered class.

.. list-table:: Top-level campaigns on release 1.2's RTL
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Run
     - Injected
     - Changed
     - Hung
     - Forbidden
   * - ``top_fault``, HQC-1, six shards of 60
     - 360
     - 106
     - 59
     - 0
   * - ``top_fault``, HQC-5, four shards of 18
     - 72
     - 18
     - 8
     - 0
   * - ``top_skip``, HQC-1, each of the 40 steps once and the two two-job cases
     - 42
     - 23
     - 10
     - 0

.. list-table:: HQC-1 campaign by place group on release 1.2's RTL
   :header-rows: 1
   :widths: 40 20 20 20

   * - Place group
     - Injected
     - Changed
     - Hung
   * - dpk_seq program counter
     - 30
     - 25
     - 21
   * - dpk_seq dpk_cmp command
     - 30
     - 17
     - 17
   * - dpk_cmp output register
     - 30
     - 15
     - 0
   * - dpk_route selects into and out of dpk_cmp
     - 30
     - 14
     - 14
   * - dpk_cmp control
     - 30
     - 13
     - 2
   * - dpk_cmp K_bar and K' registers
     - 30
     - 8
     - 0
   * - scratch read and write selects
     - 30
     - 7
     - 2
   * - dpk_cmp select
     - 30
     - 4
     - 0
   * - dpk_seq step register
     - 30
     - 3
     - 3
   * - dpk_cmp pass A, pass B, input streams
     - 30 each
     - 0
     - 0

In release 1.2's skip campaign the ten hung jobs are the skips of the two ek reads and of the eight
J and G absorb steps. The thirteen other changed outputs come from the skips of the ciphertext read,
the two sigma reads, H(ek), both squeezes, the select, the zeroization, the two key writes and the
key port, and from both two-job cases. Every other skip leaves the outputs as they were.

On this release's RTL a simulator run of ``top_fault`` with 72 faults at HQC-1 put all 18 faults of
pass A, pass B and the input streams in compare steps, and none of them changed an output.

The run times below were taken on a loaded 8-core machine, those of the full top-level campaigns
on release 1.2's RTL and those of the samples and ``top_key_status`` in Verilator on the final RTL.

.. list-table:: Campaign run times
   :header-rows: 1
   :widths: 40 20 40

   * - Target
     - Wall time
     - Where it runs
   * - ``test-cmp-fault``
     - 1.5 to 2 min, two shards with the directed cases and the build of the copy
     - CI
   * - ``test-top-fault``
     - 67 min, ten shards side by side (53 to 54 min per HQC-1 shard, 64 to 67 min per HQC-5
       shard)
     - outside CI
   * - ``test-top-fault-sample``
     - 348 s
     - CI
   * - ``test-top-fault-keysel``
     - 211 s
     - CI
   * - ``test-top-skip``
     - 25 min
     - outside CI
   * - ``test-top-skip-sample``
     - 34 s
     - CI
   * - ``test-top-key-status``
     - 39 s
     - CI

Conformance and known-answer mode
---------------------------------

The independent implementation is the Python package pqcrypto 1.0.0, pinned in
``dv/requirements.txt``. Its Python binding has no seeded entry points, so it cannot be given the
engine's seeds. Its dk ends with seed_KEM, from which a key generation in known-answer mode must
rebuild the package's whole key pair, and its ciphertexts and keys are checked through the engine's
decapsulation and the package's. Encapsulations from supplied m and salt are compared byte for byte
against the C model only. Published known-answer files are not fetched.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``hqc_sizes`` (``make test-hqc-sizes``)
     - The package's ek, dk, ciphertext and shared-secret sizes at HQC-1, HQC-3 and HQC-5 equal
       2,241, 2,321, 4,433 and 32, 4,514, 4,602, 8,978 and 32, and 7,237, 7,333, 14,421 and 32 (V3)
     - each level
   * - ``conformance`` (``make test-conformance``)
     - The C model and the Python reference with the conformant blocks against the package at each
       level: known-answer key generations from the package's seed_KEM give its ek and dk byte for
       byte, its ciphertexts decapsulate to its K, tampered ones to its own decapsulation result,
       and it decapsulates the model's ciphertexts to the model's K (V1, V2)
     - each level, each tampered class
   * - ``header`` (``make test-header``)
     - The register header's conformant blocks pass the PARAM rules, are current with their
       generator, build the same words through the header's field macros, and equal the test
       cases ``kg_param_hqc1_std`` to ``kg_param_hqc5_std``
     - each level
   * - ``hqc_interop`` (``make test-hqc-interop``, outside CI; ``make test-hqc-interop-quick`` in
       ``make test``)
     - Through the real ports with the conformant blocks at each level: the engine's key pairs with
       the package's encapsulation and decapsulation by both, the package's key pairs with the
       engine's encapsulation and the package's decapsulation, and the package's ciphertexts, valid
       and in each tampered class, through the engine's decapsulation. Known-answer key generations
       from the package's seed_KEM equal the package's ek and dk, and a known-answer encapsulation
       equals the model's and decapsulates in the package. At HQC-1 also 1, 2 and 4 lanes with
       hiding on and off. The scoreboard runs every job in the model as well (V1, V2)
     - each level, each direction, each tampered class, each lane count with and without hiding
   * - ``kem_cycles`` and ``kem_reject`` with the conformant blocks
     - A decapsulation at HQC-1 with the conformant block stays within 75,000 cycles, and the
       address-rule comparisons of the valid and tampered runs hold with the conformant blocks
     - conformant HQC-1 decapsulation, each tampered class
   * - ``top_kat_mix``
     - Known-answer key generations under both key schedules and a known-answer encapsulation in one
       context beside ordinary jobs in others, against the model. The same supplied job twice on
       different entropy gives the same ek, XOR of the dk shares, ciphertext and K, takes only whole
       24-word reseeds, and sets record bit 52
     - supplied key generation under each schedule, supplied encapsulation, record bit set, each
       conformance field set in an admitted job
   * - ``top_kat_lock``
     - LOCK set while a supplied job runs: the record has bit 52 set, KA_CTRL reads back frozen
       after a write that would clear ENABLE, and a later supplied descriptor of a context whose bit
       is clear ends with DESC (V4)
     - lock set during a supplied job
   * - ``top_kat_desc``
     - SUPPLIED with the context's bit clear and SUPPLIED on a decapsulation with every bit set end
       with DESC, with no read of the parameter block or of any buffer and record bit 52 clear. w8
       misaligned or with upper bits set gives DESC, and a supplied buffer outside the window gives
       WINDOW (V4)
     - DESC for a clear bit, DESC for a decapsulation
   * - ``top_kat_abort``, ``top_kat_alarm``
     - ABORT and the alarm at several offsets into the supplied-input reads of key generation and
       encapsulation: the status is that of a stop during a dk read, the DMA's split share read
       buffers and the scratch are zero afterwards, and record bit 52 is set
     - abort in a supplied read, alarm in a supplied read

Idle power
----------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Checks
     - Cover points
   * - ``top_idle``
     - With all rings empty, ``seq_all_unit_en`` and ``ram_any_cs`` stay zero and no flop outside
       dpk_host is enabled over 10,000 cycles (R7)
     - after the zeroization that follows reset, after a job, after an alarm is cleared
   * - ``top_power`` (``make test-top-power``)
     - After jobs of every operation at every lane count, with all rings empty, no port moves, no
       enable or chip select is high and no gated clock (units, multiplier lanes, DMA) has an edge
       over 10,000 cycles. Between jobs only the DMA's clock may run, for the host's transfers.
       Every enabled unit has its clock edge in every cycle.
     - 1, 2 and 4 lanes, each operation
   * - ``top_power_steps`` (``make test-top-power-steps``), with the same checks in
       ``top_abort_offsets`` and ``top_alarm_clear``
     - In every cycle of a job, from its start to its report, the enables and RAM selects match a
       row of the step table, and the gated clocks that have an edge are exactly the row's units,
       with the active lanes for the multiplier, or every unit and lane in the drain, clear and
       zeroization rows. The DMA may also run on its own gate. Once the alarm is seen the clear takes
       every unit, in a key generation too, and the zeroization may select every RAM while the
       sequencer sweeps every RAM. A step that enables the PRNG draws from it, unless the drain
       follows it because an abort or alarm cut it short.
     - each operation at each lane count, an abort part way, aborts and alarms in each one-cycle
       state and at the end of the closing sweep
   * - DMA checker (every test with the DMA)
     - The DMA's gate is open whenever a read or write buffer holds a word and while a drain runs,
       and nothing is handshaken while it is closed. An alarm that the DMA has not taken opens the
       gate for the next edge, and the drain starts at the first edge the gate passes, except the
       first passed edge after reset, which only takes the unit out of reset. At the end of every
       drain, after each job and after an alarm, the read buffer RAMs, their output stages and the
       capture registers hold zero.
     - ``kem_reads``, 40-cycle read latency with eight bursts in flight
   * - Clock gate enables (``make synth``, ``make pnr``)
     - Static timing traces the enable of every gate cell in the synthesized netlist and in the
       routed one. Each enable must start at exactly one register and pass only buffers and
       inverters, and meet the clock gating check of the constraints (50 ps setup and 10 ps hold on
       top of the cell's own) at every corner. The synthesis summary and the layout report fail
       otherwise
     - every gate cell: units, multiplier lanes, staged shares, PRNG draw slots, DMA

Layout
------

``make pnr`` lays out the synthesized netlist under the stock flow for ASAP7 at 384 MHz (2,604 ps).
The routed netlist is then timed with its extracted parasitics at the WC and BC corners, with
propagated clocks, and the report check reads the flow's reports and that timing log. The check
fails when a report, a section of the log or one of the figures below is missing, or when a line
inside a section cannot be read.

.. list-table::
   :header-rows: 1
   :widths: 65 35

   * - Figure
     - Pass
   * - Worst setup and worst hold slack, WC and BC
     - 0 or more
   * - Clock skew for setup and for hold, WC and BC, with its launching and capturing clock pins
     - reported
   * - Earliest and latest clock latency at register and macro clock pins, and their spread, WC
       and BC
     - reported
   * - Nets, unrouted nets, router DRC violations
     - every net routed, no violation

The clock skew is the largest difference in clock latency between the two clock pins of a timed
check, and clock gating checks count as well. A gate cell's clock pin is reached ahead of the branch
it drives, so the largest skew lies between a gate cell and the register that drives its enable. It
measures the insertion delay of that gate's branch rather than the balance of the tree. The balance
is given by the latency spread, which runs from the earliest arrival at a register or macro clock
pin on a min path to the latest on a max path. Neither figure has a limit of its own, because the
setup, hold and clock gating checks already include it.

Formal proofs
-------------

``make formal`` runs the proofs below with SymbiYosys. Every task of a proof is a make target of its
own, named after the proof and the task (``formal-dma-read``), and ``formal-dma`` runs all the tasks
of that proof. ``make -jN formal`` therefore keeps N tasks running and starts the longest ones first.
A task passes only if SymbiYosys ends it with PASS, so a task that fails, ends undecided or runs out
of time fails the target. A k-induction task runs its base case and its induction step as two
processes. Each proof has a harness in ``dv/formal`` that drives the shipped RTL, at other parameter
values where a reduction is stated, and writes its properties as immediate assertions on auxiliary
counters and shadow registers. The bound checkers, which run in the unit tests and the top-level
tests, carry the same properties as concurrent assertions, as listed at the end of this section. A
cover task per proof shows that the antecedent of each property is reached from reset.

.. list-table::
   :header-rows: 1
   :widths: 12 20 40 28

   * - Target
     - Unit and reduction
     - Properties
     - Method
   * - ``formal-dma``
     - dpk_dma always enabled, with the sequencer's next gate value free, the alarm free and the
       clear free in any cycle whose edge the gate passes, no window check and commands of at most
       8 words in the first 8 KB. SLVERR on R and B, except OKAY on R for the read order. Read buffer
       of 8 words per domain (128 shipped), and 2 words with commands of at most 2 words for one of
       the covers
     - At most 8 reads in flight and none lost by the burst tracker, and a read of the other ID only
       after the last beat of the current one and an idle cycle. A drain ends only after every R
       beat and B response the bus owed has been taken and counted once, with no address or W beat
       offered, the burst and response trackers, reservations and buffers empty, and every read
       buffer word, RAM read register, capture register, output stage and write buffer slot at zero
       (k-induction). Each R beat held in exactly one place between the bus and its stream, no slot
       written before it is released, and each word leaving its stream once and in arrival order,
       for one symbolic watched beat, across drains (k-induction). W beats follow the offered AW bursts
       with WLAST on the last beat, W idle between domains, and each B response taken once by the
       tracker of its ID (k-induction). An alarm starts its drain as the DMA checker requires
       (k-induction). In the write proof the commands of one domain, chosen freely at reset, are key
       writes. The key strobes equal WSTRB on each W beat of that domain that the bus takes, are
       zero in every other cycle, and carry the beat's domain (k-induction)
     - k-induction, length 12 for the flight and drain rules, 6 for the read order and 4 for the
       write bursts. Covers to depth 24 and, at the 2-word buffer, 20. A partial key beat is
       covered on the last beat of a burst
   * - ``formal-cmp``
     - dpk_cmp, no reduction. Once the enable falls between the start of a key command and its
       done, the unit is enabled again only with the clear, and the context is fixed during a
       command, as the sequencer and dpk_host provide
     - No beat and a zero port while the enable is low. Share 0, then a cycle with ``key_valid_o``
       low and ``key_data_o`` zero, then share 1 of the same command. Key port beats come from the
       output register, and share 1 is shown only after share 0 has been taken, from its own
       register, so the two shares never meet on the port. A key load takes its words from the
       scratch. Data, context and share are held while the beat waits, unless the enable's fall or
       a clear withdraws it, and then the port is zero in that cycle. No beat after a withdrawal
       until a new command. A key command is done only after both transfers, or without either
       when ``cmp_seq_key_ok_o`` is low. In a key write only the commanded share's write
       stream is valid and the other is zero, the words leave in order and once each with last on
       word 3, a word not taken is held, and the write is done after 4 words with the output
       register back in place, or at once without a word when the load count is not 4. A word or
       a beat is offered only when the output register's load count is 4
     - k-induction, length 3 (``keyport``). Cover to depth 24, reached at steps 4 to 14. The
       covers of a refused key write and a refused key port command are reached within that depth
   * - ``formal-cmp-select``
     - dpk_cmp without faults and no reduction, from a clear with every input free (enable,
       strobes, last positions, parameters, randomness and data). A new command starts only after
       the previous one is done
     - At the select's done the two shares of the output register XOR to K' when both passes saw
       equal strobed bytes with the counts latched at init and each key register was loaded once,
       to K_bar when both failed with each register loaded once, and to K_bar xor R when exactly
       one pass was equal. A load count other than one gives the infected value. Each key load
       takes exactly 4 words. The select draws R whatever the results. The harness counts the
       output register's word loads from the ports alone (a select draw after the first loads a
       word at the next enabled cycle, a scratch word loads at once), and ``out_loads_q`` equals
       that count in every cycle. No pass result enters the count. ``cmp_seq_key_ok_o`` is high
       exactly when the count is 4, a complete select adds 4, so a select from a cleared unit
       allows the key, and a word on either key write stream or a key port beat comes only at a
       count of 4
     - k-induction, length 2 (unbounded). Cover to depth 42 (``reach_select``), reached at steps
       19, 21, 37 and 41. Three more covers (a key write word, a refused key write and a second
       select) are reached within that depth. A select giving K' after two compare steps per pass
       is first reached at step 59 (239 s), which is too long for CI, so that cover is left out
   * - ``formal-host``
     - dpk_host_job alone, 16 contexts, no reduction (``admit``). dpk_host_regs with its 16
       dpk_host_ctx and dpk_host_job, register writes driven freely, ring sizes of at most 8 entries
       (``rings``)
     - A context that stays eligible is admitted within 15 admissions of others. One job at a time.
       Each descriptor is fetched once per admission, each fetched descriptor gets exactly one
       completion record (or the ring fault of its record write) before the next admission, events
       carry the context of the job, and an abort reaches only the job of its own context. With the
       rings, for one symbolic watched context, descriptor slot and record slot: a fetch takes the
       slot at DESC_HEAD of the job's own ring, at DESC_BASE + 128 * DESC_HEAD, only while the ring
       holds a posted descriptor, and DESC_HEAD then moves to next(DESC_HEAD). The watched slot is
       fetched only after a doorbell posted it and stays between DESC_HEAD and DESC_TAIL until then,
       so each posted descriptor is fetched exactly once and in ring order. No fetch is requested
       after an abort of the context seen since its admission, and the descriptor stays in the ring.
       A descriptor is taken only once its 16 beats are in or its read failed, and never after an
       alarm seen before its last beat (``admit``). The record is written to CPL_BASE + 16 *
       CPL_TAIL of the job's own ring, carries the index of the fetched slot, and CPL_TAIL moves to
       next(CPL_TAIL) only on its write response. A record is never written while the ring is full,
       and never to the watched slot while it holds a record that firmware has not consumed through
       CPL_HEAD
     - k-induction, length 8 (``admit``) and 2 (``rings``). Covers to depth 30 and 20
   * - ``formal-seq``
     - dpk_seq with sweeps of 4 words after a job and 8 words after reset or alarm (1,024 and 2,048
       shipped)
     - No admission before the sweep has zeroed every address since the last admission, and the
       first admission after reset waits for the full sweep. A step that writes a RAM resets the
       zeroed marks, so the rule covers writes after the zeroization inside the program, and no
       step writes a RAM while that zeroization holds. A reseed request or a PRNG boundary comes
       only in a cycle in which the PRNG is enabled and its gate is open, and the multiplier is
       never enabled without the PRNG (``sweep``). In a decapsulation dpk_cmp is
       cleared before its first command. The key writes and the key port start only after the
       select and after every address has been zeroed, and only when ``cmp_seq_key_ok_i`` (a free
       input of the harness) was high in the cycle in which the step was read from the program.
       The DMA writes to the K buffers follow the same rule. No step routes the scratch into
       dpk_cmp or uses ``CmpKeyLoad``, and the job ends with dpk_cmp, the DMA and the route
       cleared after the last key command (``keys``)
     - abc pdr, unbounded, for both tasks. Cover to depth 40, reached at step 29
   * - ``formal-route``
     - dpk_seq with every input free and the sweeps of ``formal-seq`` (``steps``). dpk_route_align
       alone with every input free, no reduction (``hold``)
     - A step that starts the route waits for the route's done, or else starts the sponge with the
       aligned field as its whole absorb input, has the sponge as the only sink of the aligned
       stream and waits for the sponge or the sampler. While that done is owed, the program counter
       does not advance, the route is not started again, and its enable falls only when the job
       stops, after which the route is enabled again only with its clear. The aligner's output is
       quiet while the enable is low, and a word offered and not taken is offered again unchanged
       at the next enabled cycle unless a clear empties the aligner
     - abc pdr, unbounded, for both. Covers to depth 40 (a route done owed and given at step 20, a
       stop with a done owed at step 21, a step fed to the sponge ended by the sampler at step 32)
       and 12 (a held word withdrawn and offered again at step 6)
   * - ``formal-prng``
     - dpk_prng, no reduction. The decoder draws alone, as the sequencer provides
       (``rm_draw_alone_a`` asserts it in simulation). The keccak and mul wants are free
     - Each bit of a step goes to at most one consumer and at most once, and the bit a consumer gets
       is that bit of the step. The decoder counts as a consumer of its three windows of a step,
       bits 0 to 447 of the keccak field, then bits 448 to 799 of it with the bits from the mul
       field up, then the low 448 bits of the sampling field. The keccak and mul fields are offered
       exactly while the decoder holds no window of the step, the sampling field and the decoder's
       window whenever the unit runs. A step comes only from a draw from an open offer or from a
       keccak or mul want while the running unit's decoder holds part of a step. Every such draw
       or want steps the unit, except the decoder's first two windows of a step drawn without such
       a want. An open offer waits unchanged until it is drawn or a want ends its step, and a field
       is zero while it is not offered (``fields``). In the cycle after such a want the decoder
       holds no window, and the keccak and mul fields are offered unless the unit is cleared or
       disabled, has failed its health test or has started a reseed (``progress``)
     - k-induction, length 2, for both tasks. Cover to depth 60, where a want ends a held step at
       step 57 and the next step is drawn right after a want at step 58
   * - ``formal-draw``
     - dpk_keccak, dpk_samp, dpk_mul, dpk_rm, dpk_rs and dpk_cmp, each alone with every input free,
       no reduction. The multiplier's lane gates stay open and its gated share registers load as
       enables, as in ``formal-mul``
     - For each consumer of the PRNG, a draw only from a valid offer while the unit is enabled, and
       a draw in every cycle that needs randomness while an offer is valid. A cycle that needs
       randomness without an offer holds the registers listed below into the next cycle, takes
       and gives nothing on its streams and RAM ports, and raises no done. For dpk_keccak and
       dpk_mul, the want output equals the need in every cycle and is low while the unit may not
       draw, a draw is exactly a want met by a valid offer, and, under the PRNG's bound as an
       assumption, a want not met in its cycle is drawn in the next one
       For dpk_cmp, each draw goes to exactly one of pass A, pass B or the select, no gadget takes
       randomness without a draw, and a select takes 5 draws, each of its 4 R words from a draw of
       its own
     - k-induction, length 2, for each unit. Covers to depths 6 to 20: the waits are first reached
       at step 2 (sampler, compare, multiplier's sampler and mask words), 4 (Keccak, decoder), 12
       (multiplier sweep) and 16 (Reed-Solomon). A wait ended by the next cycle's offer is reached
       at step 3 (multiplier) and 5 (Keccak)
   * - ``formal-mul``
     - dpk_mul at 1, 2 or 4 lanes and weights of at most 3, with a conversion stand-in of latency 2
       that returns any value below n. Tasks at m = 4, 6 and 16 without hiding and at m = 16 and 17
       with hiding, m = 16 also with t1 = 15 and j = 7, where t2 wraps. The cover task keeps the unit
       enabled, the randomness valid and no clear, with one lane and weights of at most 2
     - On each lane's dense read port and on the accumulator read and write ports in use, each
       segment's accesses go to consecutive words mod m from its first word, the two segments make m
       accesses between them, and the second starts where the first ends, so a sweep visits each word
       exactly once. The share-1 accumulator ports follow share 0
     - k-induction, length 2, for each m. Cover to depth 100: the first hidden sweep ends at step 49
       and a later one at step 81

The reductions keep the shipped RTL and set parameters that default to the shipped values
(``RdDepth`` of dpk_dma, ``ZeroWords`` and ``ResetWords`` of dpk_seq). The sequencer's reduction keeps
every branch of the sweep control, because only the two end compares depend on the lengths.
The host and route harnesses leave ``key_job_bad_i`` of dpk_host_job and ``cmp_seq_key_ok_i`` of
dpk_seq free, because their properties depend neither on the status nor on the key steps.
The consumers' side of the randomness handshake is proved in ``formal-draw``, from any state, with
the definitions of "needs randomness" that the units' checkers use. A clear or a start counts as a
restart and is left out, because dpk_keccak, dpk_rm, dpk_rs and dpk_cmp reload their counters on a
start in any state. dpk_mul is the exception for the clear. Its draw does not depend on the clear,
so it needs randomness and draws in a cycle that clears it, and only its hold leaves that cycle
out. The held registers are those below. For dpk_keccak they include the checker's frozen set.

.. list-table::
   :header-rows: 1
   :widths: 12 34 54

   * - Unit
     - Needs randomness
     - Held through a cycle without an offer
   * - dpk_keccak
     - A chi group is issued (``chi_issue``)
     - Both state shares, phase and round, the sponge state, lane, byte and word counts, the pad
       flag and both chi gadget outputs. No absorb beat and no squeeze word loaded, done low
   * - dpk_samp
     - The sample pipeline or the compares run (``in_pipe``, ``in_match``)
     - State, every pointer and count, samples in flight, the byte buffer, the bank, the accept
       bits and the registers of every pipeline stage, compare and select. No squeeze word taken,
       no conversion step, no coefficient or dense RAM access, done low
   * - dpk_mul
     - A sweep step (``ctrl_advance``), the sampler or conversions of the next chunk
       (``prep_ctrl_aux_busy``), the mask words of a new job, and the hiding start, jitter and
       select bits while the auxiliary word is free, in any enabled cycle outside the idle state
     - In every running cycle without an offer: the mask register, the select buffer, the mask
       word count and the sampled rotation. The sweep counters and tokens outside the setup cycle,
       the sampler's slot walk outside a chunk kick-off, the hiding start outside a chunk load, the
       chunk state in a sweep and the sampler's state while it is busy. No conversion request,
       coefficient read or accumulator or dense RAM access, and the control does not reach done
   * - dpk_rm
     - An advancing cycle in which a gadget holds data (``rand_need``), with the symbol register
       free
     - The codeword reader, the lane groups, every stage from the bit conversion to the tournament,
       the transform control, the symbol count and the valid lines of the randomness gate. No
       accumulator read and no symbol loaded. A symbol already offered can still be taken, and only
       the encoder can raise done
   * - dpk_rs
     - A masked step (``masked``)
     - State, index, group and step, the received symbols, syndromes, both BM polynomials, omega,
       the public accumulators, every multiplier lane, the held select words, the pipeline tags and
       the zero tests. No symbol or word taken or given, done low
   * - dpk_cmp
     - An init, drain or select multiply step, or a word step once both streams offer a word
     - State, word and drain counts, the difference words and their valid line, the zero test,
       accumulator and select gadgets, the select difference and the held key words. Nothing taken
       from the streams or the scratch, done low

Each induction closes at length 2. From an arbitrary state it needs three auxiliary invariants,
proved with the rest: dpk_samp never runs a vector command in word mode, dpk_rm decodes only in
decode mode and never past its last symbol. The multiplier's eligibility and pick lookahead is not in its held set, because it is
reloaded from the held counters and select buffer in every sweep cycle.

The wants of dpk_keccak (``keccak_prng_want_o``) and dpk_mul (``mul_prng_want_o``) are connected in
their harnesses. The want must equal the harness's need in every cycle, so it never comes a cycle
early or late, and it must be low whenever the unit may not draw (enable low, and for dpk_keccak
also a restart). A draw must equal the want and the valid together. The progress half assumes the
PRNG's bound, written as one expression, that the valid is high in every cycle that follows a cycle
with a want and no valid. Under it, a want that is not met in its cycle must be drawn in the next
cycle, unless the unit is disabled or restarted in that cycle or, for dpk_mul, was cleared in the
cycle of the want. The PRNG gives the bound only in run mode and outside a cycle in which a reseed
starts, and its checker asserts it as ``want_served_a``. Both inductions still close at length 2.
The multiplier's progress needs four more auxiliary invariants of its control, also proved with the
rest:

- The state is one of the seven of its enum.
- The sampler and conversions of the next chunk are busy only in the idle, wait and boundary
  states, or in the setup and sweep of a chunk that is not the last. A want of the done state
  would otherwise end without a draw, because done moves to idle without randomness.
- A chunk kick-off is pending only in the wait state or in the setup of a chunk that is not the
  last.
- In every sweep cycle without an issue or a clear, the lookahead equals the value that the
  counters give. A waiting sweep step reads the lookahead again in the next cycle.

In the planted faults below, the progress rule fails only together with the rule that the want
equals the need, because a unit that withdraws its want in a wait leaves the need of its held state
without a want.

Each unit has a cover task of its own (``formal-draw-reach_keccak`` and so on, all six run by
``formal-draw-reach``), which reaches from reset each kind of wait in the table and a draw that ends
a wait. One cover model of all six units took 3.5 minutes to read in and several seconds a step, so
the covers are split by unit, each to its own depth. The one wait not covered is that of the
sampler's compares, which start only after the first sample has passed the word scaling, more than
70 cycles after a start. Its induction holds from any state like the rest, and the sampler's unit
test drops the randomness valid at random in every state, where ``rand_stall_hold_a`` checks the
same hold. The base case of length 2 ends before the first wait, so a fault in the hold shows up as
a failed induction step and the task ends UNKNOWN, which fails its target.

The PRNG proof marks one symbolic watched bit as given once a consumer draws it, and clears the
mark whenever the generator state is written. Its induction closes at length 2 with four auxiliary
invariants: the harness's count of the decoder's windows in the step matches the unit's, that count
stays below three, the watched bit is marked exactly when it lies in a window the decoder has taken
in the step, and the decoder holds part of a step only in the run mode. The progress task asserts
the progress bound and these four invariants alone, and closes at the same length.

The ring proof watches one context, chosen freely at reset, and assumes for it only the register use
that the specification asks of firmware. DESC_SIZE and CPL_SIZE are written while ENABLE is 0, the
context has no job and both rings are empty, and leave the current index inside the ring. A
DESC_TAIL write moves the tail forward over free slots only, and a CPL_HEAD write moves the head
forward over written records only. All other registers, the other contexts and the AXI-Lite address
range are written freely (writes reach mapped registers only, as dpk_host_axil passes them). The
harness parameter ``RingLimit`` bounds the ring sizes that firmware may write and defaults to the
shipped limit of 65,535 entries. The task sets it to 8, which keeps every wrap and full-ring case of
the index arithmetic. At the shipped limit the same induction of length 2 also passed in one run,
but took 446 s of wall time (278 s CPU) at a load average of about 15, which is over the budget of a
CI task. The solver then has to relate the ring intervals through 16-bit compares and increments.

The induction closes with these auxiliary invariants: the watched descriptor is posted exactly when
its slot lies between DESC_HEAD and DESC_TAIL, the watched record is unread exactly when its slot
lies between CPL_HEAD and CPL_TAIL, every index stays below its ring size (or at 0 while the size is
0), an eligible context idle in the job engine has a posted descriptor and a free record, the job's
snapshot and slot addresses match the context's registers, and the job state tells whether its
descriptor has been fetched and recorded. The admission bound is left to ``admit``, whose free
eligibility, abort and register inputs include every behaviour of the register file. The cover task
``reach_rings`` writes only the watched context with full strobes, keeps the alarm low and the
sequencer and the DMA ready, and returns no read data, so a job ends on a bus error of its
descriptor fetch and then writes its record. It reaches a job cut by an abort before its fetch at
step 9, the fetch of the posted watched slot at step 10, a record that fills a 2-entry ring at step
18 and the consumption of the watched record through CPL_HEAD at step 19.

The DMA harness raises the alarm and the clear as dpk_seq can. The clear is taken only in a cycle
whose edge the unit's gate passes, because the sequencer opens the gate for every state that
clears. The read beats count from zero again in every cycle in which the unit wipes its buffers, so
the read order holds for the words of every drain-free stretch and no word of a drained read
reaches a stream. The read order keeps OKAY responses because an error drops the remaining words of
its command. The drain rules close with auxiliary invariants: a drain keeps the gate open, a sweep
zeroes the words below its pointer, the buffers are empty during a drain, and the write model's
open bursts, responses owed and due, and queue pointers agree with the unit's write queue and
response trackers. The write bursts close at length 4 once the model's bursts are tied to the
unit's queue entries, its data register and its beat count, and the W domain to the register's
domain and gap flag. yices had not finished that induction after 10 minutes, and bitwuzla proves
it in under a minute. The model keeps 16 bursts, because the unit's queue holds 8 and the burst
whose last beat waits in the data register makes a ninth. A cover reaches 9 open write bursts at
step 19, so ``write_bursts_open_a`` bounds them at 9 and not at 8.

The read order closes at length 6 with the flight and drain rules and these invariants: the burst
tracker holds the model's owed bursts in order, with the one on the address channel last, and the
reservation equals their beats still to come. Every word held in an output stage slot, the RAM
read register, a RAM word or the capture register carries the watched bit exactly when its place in
the order of its domain is the watched beat. After a drain under the alarm the unit stays empty
until the alarm falls, and no read error is held. yices and abc pdr had not closed the read order
in runs of up to 12 minutes before these invariants were added.

The covers reach every case of the properties from reset. At the 8-word buffer the word held in a
reused slot leaves its stream at step 19, and with a 2-word buffer at step 16, after a full buffer
and a change of read ID at step 9. A drain that took read beats and W beats ends at step 17, and a
drain under the alarm at step 16. An alarm that met the gate shut is still untaken when the gate
opens at step 5. Disabling the unit while it is busy is excluded because the sequencer never does
it (its checker asserts so). The gate model passes every edge, so in the proof
the unit leaves reset at its first edge even with its gate shut. The later drain start after reset
is therefore checked in simulation only.

Every assertion of a harness has a concurrent counterpart in the checker bound to its unit, with the
exceptions given below the table. A property that the proof states for one symbolic watched beat,
bit or address is checked in simulation for every beat, bit or address at once. The harness's
environment assumptions are asserted too, where the environment exists in simulation.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Proof
     - Checker assertions
   * - ``formal-dma``
     - ``reads_in_flight_a``, ``read_burst_tracked_a``, ``read_tracker_count_a``,
       ``read_domain_change_a``, ``read_issue_domain_a``, ``read_owed_domain_a``,
       ``read_in_order_a``, ``read_words_kept_a``, ``read_slots_reserved_a``,
       ``write_beats_with_aw_a``, ``write_domain_apart_a``, ``write_idle_zero_a``,
       ``write_response_counted_a``, ``write_responses_owed_a``, ``write_bursts_open_a``,
       ``write_queue_count_a``, ``drain_end_quiet_a``, ``drain_end_zero_a``, ``sweep_in_drain_a``,
       ``drain_gate_open_a``, ``alarm_held_empty_a``, ``alarm_gate_open_a``, ``alarm_drains_a``,
       ``key_strb_taken_beat_a``, ``key_share_a``
   * - ``formal-cmp``
     - ``key_quiet_a``, ``disabled_quiet_a``, ``key_share1_owed_a``,
       ``key_none_after_withdrawal_a``, ``key_offer_between_words_a``, ``key_gap_zero_a``,
       ``key_share0_alone_a``, ``key_share1_alone_a``, ``key_offer_held_a``,
       ``key_withdrawn_zero_a``, ``key_clear_withdraws_a``, ``key_done_after_both_a``,
       ``key_state_in_a``, ``key_state_out0_a``, ``key_state_gap_a``, ``key_state_out1_a``,
       ``key_state_done_a``, ``key_registers_quiet_a``, ``key_mode_states_a``,
       ``wr_needs_count_a``, ``key_needs_count_a``, ``wr_refused_ends_a``, ``key_refused_ends_a``.
       ``key_state_done_a``, ``key_done_after_both_a`` and ``wr_done_after_four_a`` allow a command
       that ends without a beat or word when the load count is not 4. Assumptions:
       ``start_when_idle_a``, ``key_ctx_fixed_a``, ``key_reenable_clears_a`` (in the unit's checker
       and, on the sequencer's outputs, at the top level)
   * - ``formal-cmp-select``
     - ``select_gives_prime_a``, ``select_gives_bar_a``, ``select_hides_bar_a``,
       ``select_infected_a``, ``key_load_words_a`` (in ``dpk_cmp_result_chk``),
       ``out_loads_count_a``, ``out_loads_pending_a``, ``key_ok_count_a``, ``select_count_a`` (in
       ``dpk_cmp_chk``)
   * - ``formal-host``
     - ``admit_within_bound_a``, ``start_single_a``, ``engine_owner_a``, ``desc_taken_once_a``,
       ``record_written_once_a``, ``record_before_idle_a``, ``job_events_own_ctx_a``,
       ``abort_own_ctx_a``, ``start_once_a``, ``fetch_whole_a``, ``fetch_after_short_alarm_a``
       (``admit``). ``fetch_posted_a``, ``fetch_head_slot_a``,
       ``fetch_not_aborted_a``, ``desc_head_step_a``, ``desc_head_next_a``, ``record_slot_a``,
       ``record_room_a``, ``record_index_a``, ``cpl_tail_step_a``, ``cpl_tail_next_a``,
       ``fetch_after_record_a``, ``record_for_fetch_a`` (``rings``). These names were matched to the
       harnesses by their comments, not compared assertion by assertion as for the other rows
   * - ``formal-seq``
     - ``admit_after_sweep_a``, ``sweep_in_range_a``, ``sweep_counter_a``, ``sweep_upwards_a``,
       ``swept_when_ready_a``, ``first_job_after_sweep_a``, ``zeroed_stays_zero_a``,
       ``a_prng_pulse_enabled`` with ``a_gate_covers_en``, ``a_mul_with_prng`` (``sweep``).
       ``cmp_cleared_first_a``, ``key_after_select_and_zero_a``, ``decaps_no_scratch_key_a``,
       ``key_holders_cleared_a``, ``key_steps_need_count_a`` (``keys``, in ``dpk_seq_key_chk``).
       Assumption: ``a_start_when_ready``
   * - ``formal-route``
     - ``align_within_step_a`` (at the top level), ``start_when_empty_a`` (``steps``).
       ``output_held_a``, ``disabled_quiet_a`` (``hold``)
   * - ``formal-prng``
     - ``step_bit_one_taker_a``, ``step_bit_taken_once_a``, ``fields_are_step_bits_a``,
       ``rm_window_step_bits_a``, ``fields_one_offer_a``, ``fields_quiet_a``,
       ``rm_field_quiet_a``, ``rm_first_window_bits_a``, ``rm_second_window_bits_a``,
       ``rm_third_window_bits_a``, ``draw_steps_a``, ``rm_window_holds_a``,
       ``no_step_without_draw_a``, ``offer_held_a``, ``rm_window_tracked_a``,
       ``rm_window_count_a``, ``step_bits_taken_by_windows_a`` (``fields``). ``held_step_ends_a``,
       ``want_served_a`` (``progress``). Assumption: ``rm_draw_alone_a``
   * - ``formal-mul``
     - ``sweep_segments_a``, ``sweep_consecutive_a``, ``sweep_segments_meet_a``, ``a_lane_dark``,
       ``a_acc_read_once``, ``a_acc_shares_paired``, ``acc_write_share1_follows_a``,
       ``job_constants_a``, ``rotations_in_range_a``, ``hiding_draws_a``, ``sweep_setup_a``,
       ``sweep_walk_a``
   * - ``formal-draw`` (wants)
     - ``want_issue_a``, ``draw_wanted_a``, ``want_next_a`` (dpk_keccak). ``a_want_need``,
       ``a_draw_wanted``, ``a_want_next``, ``state_known_a``, ``prep_busy_a``, ``kick_a``,
       ``lookahead_a`` (dpk_mul, with ``rand_need`` of its bind equal to the harness's need). The
       progress rule is asserted with the next cycle's valid in its antecedent in place of the
       assumption, which the PRNG checker asserts as ``want_served_a``

The exceptions are auxiliary invariants that the induction needs and that speak only of the harness
or of the multiplier's token pipeline. The DMA harness asserts that its own memory model keeps its
queue pointers in step with its counts and holds nothing before the first read, which no checker
repeats. Its write induction ties each burst of the model to an entry of the unit's write queue and
to the beat count of the data register. Its read induction ties the model's owed bursts to the
burst tracker and the reservation, and the watched bit to each held word. Its drain rules name
each RAM word, output stage slot and write buffer slot. The checker states these rules through
``write_queue_count_a``, through ``read_in_order_a`` and ``read_words_kept_a`` for every beat at
once, and at the end of a drain through ``drain_end_zero_a`` and the zero count of every read
buffer word. The alarm drain rule also uses the invariant that the unit is out of reset once its
gate has passed an edge.
The multiplier harness asserts, for every token still in the five pipeline stages of a
sweep, its kind, read and write positions and flags, and the branch read addresses and checker
counts that follow from them. These are not written as concurrent assertions, and the sweep rule
they support is checked directly by ``sweep_consecutive_a`` and ``sweep_segments_meet_a``.
The proof holds n fixed for the whole run, so it asserts the job constants and the rotation ranges
in every cycle. The unit takes a new n with each job, and ``job_constants_a`` and
``rotations_in_range_a`` check them only while a job runs.

An abort or an alarm while a key beat is offered takes the sequencer to its drain state, which
enables the DMA alone, so the compare unit's enable falls in the middle of the beat and the clear
follows in the next cycle. The unit gates its key port with the enable, so the beat is withdrawn
in the cycle in which the enable falls, as the specification requires, and the proof covers this
case. Its assumption is only that the enable, once it falls between the start of a key command and
its done, comes back with the clear. The sequencer holds the enable through every command until its
done and drops it in the middle only at the drain, so the assumption holds, and
``key_reenable_clears_a`` asserts it at the top level in every test. The unit test keeps the enable
high through key commands for the same reason, and pauses it in the other commands only.

The byte aligner meets the same drain. An abort or an alarm while it holds a word that its sink has
not taken disables the route in the drain state with the word held, and the clear in the next cycle
empties it. The aligner withdraws its output while the enable is low and would offer the word again
unchanged, which ``hold`` proves, so ``output_held_a`` compares the next enabled cycle with the word
kept by the checker. ``formal-route-steps`` proves the sequencer's side with its inputs free. There
the route's done stands for an empty aligner, because the route counts the aligner's last word among
the agents of its done. The steps of y and x, of h, of r2, e and r1, and of y alone in decapsulation
end on the sampler or the sponge instead. The sponge cannot squeeze before it has absorbed its whole
input, and the proof shows that this input is exactly the aligned field, so the aligner is empty
before either unit is done. These two facts span two units and have no concurrent counterpart of
their own. ``align_within_step_a`` checks the joint result at the top level in every test, on the
free-running clock. While the aligner is busy or holds a word, the route stays enabled and the
sequencer's program counter does not advance, unless the job stops. The same drain withdraws the
absorb stream from the sponge, and ``abs_held_a`` of the Keccak checker allows that withdrawal in
the cycle in which the stop disables the sponge. ``top_align_stop`` stops jobs at such words.

The tasks, their engines and their run times are listed below in the order in which ``make -j``
starts them. The times come from one run of ``make -j4 formal`` on the 8-core development machine
while other jobs held its load average between 19 and 24, and the run took 358 s. The two ring tasks
of ``formal-host`` were timed alone, at a load average of about 13. CPU time is that
of SymbiYosys and its solvers, which depends less on the load than the wall time does. The DMA read
order and write bursts run on bitwuzla.
The DMA rows come from a later run of ``make -j2`` of the DMA tasks at a load average of 18 to 27,
after the key strobe properties were added.
The multiplier's traces are simulated from the witness, because bitwuzla took 5 minutes to return
every net of the 50-step cover trace and 17 minutes for the 81-step one. The three PRNG tasks were
timed in one run of ``make -j2 formal-prng`` (65 s of wall time, load average 23 to 25) after the
keccak and mul wants came to end a step the decoder holds. The ``formal-draw`` tasks were timed in
one run of ``make -j2 formal-draw``, which took 345 s of wall time and 490 s of CPU time while other
jobs held the load average at 16. Split over the two jobs, its CPU time comes to about 4 minutes.
All of them run on bitwuzla, which finished the Keccak proof in 34 s where yices took 227 s. The
Keccak and multiplier rows were timed again after their wants were connected, in runs of
``make -j2`` at a load average of 18 to 26.
The compare unit, ``formal-draw-cmp``, sequencer and route rows were timed in one run of
``make -j2 formal`` (42 tasks), which took 16 min 7 s of wall time and 29 min of CPU time. After the
output register's load count was added, ``formal-cmp-select``, ``formal-cmp-reach``,
``formal-cmp-reach_select`` and the sequencer tasks were timed again, two tasks at a time in runs
of ``make -j2``. Their CPU time was not recorded.

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - Task
     - Engine
     - Wall time (s)
     - CPU time (s)
   * - ``formal-mul-hide_m17``
     - smtbmc bitwuzla
     - 300
     - 125
   * - ``formal-mul-reach_hide``
     - smtbmc bitwuzla
     - 233
     - 107
   * - ``formal-draw-rs``
     - smtbmc bitwuzla
     - 128
     - 104
   * - ``formal-prng-fields``
     - smtbmc yices
     - 64
     - 42
   * - ``formal-draw-reach_rs``
     - smtbmc bitwuzla
     - 74
     - 63
   * - ``formal-draw-rm``
     - smtbmc bitwuzla
     - 129
     - 91
   * - ``formal-mul-hide_m16_wrap``
     - smtbmc bitwuzla
     - 88
     - 39
   * - ``formal-draw-reach_rm``
     - smtbmc bitwuzla
     - 72
     - 52
   * - ``formal-host-reach_rings``
     - smtbmc yices
     - 60
     - 50
   * - ``formal-host-rings``
     - smtbmc yices
     - 55
     - 38
   * - ``formal-mul-hide_m16``
     - smtbmc bitwuzla
     - 61
     - 32
   * - ``formal-prng-reach``
     - smtbmc yices
     - 51
     - 39
   * - ``formal-draw-reach_keccak``
     - smtbmc bitwuzla
     - 36
     - 30
   * - ``formal-draw-samp``
     - smtbmc bitwuzla
     - 79
     - 57
   * - ``formal-dma-read``
     - smtbmc bitwuzla
     - 44
     - 34
   * - ``formal-cmp-keyport``
     - smtbmc bitwuzla
     - 25
     - 24
   * - ``formal-dma-reach``
     - smtbmc yices
     - 70
     - 38
   * - ``formal-draw-reach_samp``
     - smtbmc bitwuzla
     - 55
     - 35
   * - ``formal-draw-keccak``
     - smtbmc bitwuzla
     - 37
     - 36
   * - ``formal-prng-progress``
     - smtbmc yices
     - 7
     - 4
   * - ``formal-mul-plain_m4``
     - smtbmc bitwuzla
     - 47
     - 16
   * - ``formal-mul-plain_m6``
     - smtbmc bitwuzla
     - 53
     - 18
   * - ``formal-mul-plain_m16``
     - smtbmc bitwuzla
     - 49
     - 17
   * - ``formal-dma-flight``
     - smtbmc yices
     - 34
     - 24
   * - ``formal-dma-write``
     - smtbmc bitwuzla
     - 73
     - 35
   * - ``formal-dma-reach_read``
     - smtbmc yices
     - 18
     - 16
   * - ``formal-cmp-reach``
     - smtbmc bitwuzla
     - 25
     - not recorded
   * - ``formal-cmp-select``
     - smtbmc bitwuzla
     - 38
     - not recorded
   * - ``formal-cmp-reach_select``
     - smtbmc bitwuzla
     - 100
     - not recorded
   * - ``formal-host-admit``
     - smtbmc yices
     - 11
     - 4
   * - ``formal-host-reach``
     - smtbmc yices
     - 14
     - 7
   * - ``formal-seq-keys``
     - abc pdr
     - 50
     - not recorded
   * - ``formal-seq-sweep``
     - abc pdr
     - 59
     - not recorded
   * - ``formal-seq-reach``
     - smtbmc yices
     - 12
     - not recorded
   * - ``formal-route-reach``
     - smtbmc yices
     - 138
     - 117
   * - ``formal-route-steps``
     - abc pdr
     - 39
     - 25
   * - ``formal-route-hold``
     - abc pdr
     - 4
     - 3
   * - ``formal-route-reach_hold``
     - smtbmc yices
     - 2
     - 1
   * - ``formal-draw-reach_mul``
     - smtbmc bitwuzla
     - 6
     - 6
   * - ``formal-draw-reach_cmp``
     - smtbmc bitwuzla
     - 8
     - 4
   * - ``formal-draw-mul``
     - smtbmc bitwuzla
     - 13
     - 10
   * - ``formal-draw-cmp``
     - smtbmc bitwuzla
     - 14
     - 10

Each proof was shown to fail on a copy of the tree with one planted line, and a task that ends
undecided or out of time was shown to fail its target. The same was done for the sequencer checker's
clock rule: with the PRNG's gate shut in the early reseed state (the fault that the first release
had), ``make test-top-mul-reseed-sweeps`` fails on ``a_gate_covers_en`` and on reseeds inside
sweeps.

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Target
     - Planted fault
     - Result
   * - ``formal-cmp``
     - The share-1 key register loads share 1 whenever it is enabled, also beside share 0
     - Fails at step 5, share 0 not alone on the port
   * - ``formal-cmp-select``
     - The select's first gadget fed with pass B's result in place of pass A's
     - Ends UNKNOWN, which fails the target
   * - ``formal-cmp-select``
     - The pass count check ignores the byte count
     - Ends UNKNOWN, which fails the target
   * - ``formal-cmp-select``
     - The output register's load count takes one more load when pass A's result is 1 at the
       select's second draw
     - Ends UNKNOWN, the induction step failing on the count, which fails the target
   * - ``formal-cmp-keyport``
     - A key write offers both share streams
     - Ends UNKNOWN, which fails the target
   * - ``formal-cmp-keyport``
     - ``key_valid_o`` gated by the clear alone, so an offered beat stays on the port while the enable
       is low
     - Ends UNKNOWN in 8 s (the induction step fails where the enable falls under an offered beat),
       which fails the target. At depth 12 the base case fails at step 7 on the same rule, a beat
       offered with the enable low. The earlier proof, which assumed the enable held through the key
       beats, passed this fault. ``make test-cmp`` fails on ``disabled_quiet_a`` and ``key_withdrawn_zero_a``
   * - ``formal-host``
     - An abort of any context counts as an abort of the running job
     - Fails at step 5, abort seen without one of the job's context
   * - ``formal-host-rings``
     - DESC_HEAD stays in place on a fetch, so the next admission fetches the same descriptor again
     - Ends UNKNOWN in 14 s (the induction step fails), which fails the target. A bounded run of the
       guided environment under abc bmc3 fails at step 11 from reset, with the watched descriptor
       fetched but its slot still between DESC_HEAD and DESC_TAIL
   * - ``formal-host-rings``
     - CPL_TAIL stays in place after a record, so the next record of the context lands on it
     - Ends UNKNOWN in 12 s (the induction step fails). The bounded run fails at step 19, the
       watched record written while CPL_TAIL still points at its slot
   * - ``formal-host-rings``
     - Ring readiness leaves out the full completion ring
     - Ends UNKNOWN in 16 s (the induction step fails). The bounded run fails at step 20, the
       context eligible with its completion ring full. In simulation ``test-host`` fails on
       ``record_room_a`` of the bound checker
   * - ``formal-dma``
     - A read of the other ID no longer waits for the reads in flight to finish
     - Fails at step 8, a read of the other ID issued with a read owed
   * - ``formal-dma``
     - A drain ends without waiting for the read burst tracker to empty
     - Fails the induction step. As a 22-step bounded run it fails at step 16 with a read owed on
       the bus after the drain and the tracker count off by the dropped bursts. The unit test fails
       on ``drain_end_quiet_a`` and ``read_tracker_count_a``
   * - ``formal-dma``
     - The zero sweep of a read buffer ends one word early
     - Fails at step 11 of the base case, a RAM word not zero once the sweep is over
   * - ``formal-dma-write``
     - A write response pops the trackers of both IDs
     - Fails the induction step, and as a 14-step bounded run at step 9, the response trackers no
       longer matching the responses owed
   * - ``formal-dma-write``
     - The key strobes do not wait for WREADY
     - Ends UNKNOWN (the induction step fails), and fails at step 7 as a 14-step bounded run.
       ``test-dma`` fails on ``key_strb_taken_beat_a`` and on the testbench's key strobe check
   * - ``formal-dma-write``
     - The key share output is tied to share 0
     - Fails at step 7 as a 14-step bounded run. ``test-dma`` fails on ``key_share_a``
   * - ``formal-dma-read``
     - An assertion that the word held in a reused slot never leaves its stream
     - Ends UNKNOWN (the induction step fails on that assertion), which fails the target in 65 s.
       The base case of length 6 ends before ``formal-dma-reach`` first covers that case at step 19
   * - ``formal-dma-read``
     - A read buffer reads its RAM at the write pointer
     - Ends UNKNOWN, the induction step failing where an output stage slot holds a word out of its
       place. As a 20-step bounded run with the 2-word buffer on abc bmc3 it fails at step 10
   * - ``test-dma``
     - The alarm no longer stops new requests once its drain is over
     - Fails on ``alarm_held_empty_a`` (24 times), with data mismatches in the drain phase
   * - ``test-dma``
     - The address generator drops the command's key flag
     - The testbench finds every key beat without its strobes. ``formal-dma-write`` fails as a
       bounded run
   * - ``test-host``
     - The key byte count wraps instead of saturating
     - 160 bytes to one share give OK, and ``key_when_counts_differ_a`` fails
   * - ``test-host``
     - The key port count wraps instead of saturating
     - Five beats in one share give OK, and ``key_when_counts_differ_a`` fails
   * - ``test-host``
     - KEY replaces any status
     - ENTROPY, BUS and ABORT records read KEY, and ``key_after_ok_a`` fails
   * - ``test-host``
     - The counts are not cleared at the start of a job
     - Jobs after one with a key delivery read KEY, and ``key_when_counts_differ_a`` fails
   * - ``formal-seq``
     - The short sweep ends one word early
     - Fails at step 26, the zeroed addresses incomplete when the sequencer becomes ready
   * - ``formal-seq-keys``
     - The zeroization moved after the first key write
     - Fails at step 163
   * - ``formal-seq-keys``
     - The key steps of decapsulation are passed over on the zeroization flag alone, without
       ``cmp_seq_key_ok_i``
     - Fails at step 188, a key step started while the count was not 4
   * - ``formal-prng-progress``
     - The keccak and mul wants tied low inside the unit, so a want no longer ends a held step
     - Ends UNKNOWN in 3 s, the induction step failing on both progress assertions, which fails the
       target. A 64-step bounded run of the same harness fails at step 58, where the decoder still
       holds its window in the cycle after the want. The same fault fails ``formal-prng-fields`` in
       46 s on the rule that such a want steps the unit. With the mul want alone tied low,
       ``formal-prng-progress`` ends UNKNOWN in the same way
   * - ``test-prng``
     - The keccak and mul wants tied low inside the unit
     - Fails with 2,108 failed checks, the first that the keccak field is not valid in the cycle
       after a want that follows the decoder's first window. The checker fails ``held_step_ends_a``,
       ``want_served_a`` and ``draw_steps_a`` 7 times each. With the mul want alone tied low, 77
       checks fail, the first on the mul want after the decoder's first window
   * - ``formal-route-steps``
     - The entropy draw steps wait for the PRNG in place of the route
     - Fails at step 19, a route start in a step that waits for neither the route nor the sponge
   * - ``formal-route-steps``
     - r2, e and r1 absorb seed_bytes bytes of theta in place of 32
     - Fails at step 55, with seed_bytes other than 32 and the absorb length apart from the aligned
       field's
   * - ``formal-route-steps``
     - A step leaves its wait without its dones
     - Fails at step 21, the program counter advancing with the route's done owed
   * - ``formal-route-steps``
     - The route's enable falls in the wait state in a cycle in which the sampler reports done
     - Fails at step 20, the enable low with a done owed and no stop
   * - ``formal-route-steps``
     - The drain goes straight to the sweep, skipping the clear
     - Fails at step 21, the route enabled again after the drain without its clear
   * - ``formal-route-hold``
     - The aligner's output is not gated by the enable
     - Fails at step 5, a word offered while the enable is low
   * - ``formal-route-hold``
     - A clear acts while the enable is low
     - Fails at step 7, a held word lost across a low enable without an enabled clear
   * - ``test-top-encaps``
     - The steps that absorb the inputs of G and J wait for no done
     - Fails on ``align_within_step_a`` (3 times), ``start_when_empty_a`` (2 times) and the
       aligner's byte scoreboard
   * - ``formal-prng``
     - The decoder's second window of a step repeats the bits of its first, bits 0 to 447 of the
       keccak field
     - Undecided at length 2 (the induction step fails where the second window gives the decoder
       another bit than the step's bit at that place), which fails the target in 46 s. The base case
       ends before the first offer at step 56. Offering the keccak and mul fields again after the
       decoder's first window fails the same way in 246 s, on the rule that they are offered only
       while the decoder holds no window of the step
   * - ``formal-draw-keccak``
     - The permutation advances in a chi cycle without an offer
     - Ends UNKNOWN, the induction step fails on the held state and round, which fails the target
   * - ``formal-draw-keccak``
     - The want is registered, so it trails the chi issue by a cycle, and the draw keeps its own
       term
     - Ends UNKNOWN in 66 s, the induction step fails on the want equal to the need, low while
       the unit may not draw, and the draw equal to the want with the valid. As a 20-step bounded
       run it fails at step 4 on the want equal to the need. ``make test-keccak`` fails on
       ``want_issue_a``, ``draw_wanted_a`` and ``want_next_a``
   * - ``formal-draw-keccak``
     - The want is the chi issue alone, without the enable and the restart
     - Ends UNKNOWN in 33 s, and fails at step 4 as a bounded run, on the want equal to the need
       and low while the unit may not draw
   * - ``formal-draw-keccak``
     - The draw leaves out the restart, so it also draws in a restarting cycle
     - Ends UNKNOWN in 40 s, and fails at step 4 as a bounded run, on the draw only while the unit
       may draw and the draw equal to the want with the valid
   * - ``formal-draw-keccak``
     - The want, and with it the draw, is withdrawn after one cycle without an offer
     - Ends UNKNOWN in 44 s, and fails at step 5 as a bounded run, on the progress rule, the want
       equal to the need and the draw of a needed offer. ``make test-keccak`` fails on
       ``want_issue_a``, ``draw_issue_a`` and ``want_next_a``
   * - ``formal-draw-mul``
     - The want is registered, so it trails the need by a cycle
     - Ends UNKNOWN in 5 s. As a bounded run it fails at step 2 on the want equal to the need and
       the draw equal to the want with the valid. The unit test fails on ``a_want_need`` and
       ``a_draw_wanted``
   * - ``formal-draw-mul``
     - The want leaves out the enable
     - Ends UNKNOWN in 5 s, and fails at step 2 as a bounded run, on the want equal to the need and
       low while the unit is disabled
   * - ``formal-draw-mul``
     - The select refill is no longer drawn
     - Ends UNKNOWN in 4 s, and fails at step 9 as a bounded run, on the draw of a needed offer and
       the draw equal to the want with the valid
   * - ``formal-draw-mul``
     - The want and the draw are withdrawn after one cycle without an offer
     - Ends UNKNOWN in 5 s, and fails at step 3 as a bounded run, on the progress rule, the want
       equal to the need and the draw of a needed offer. The unit test with stalls fails on
       ``a_want_need``, ``a_want_next`` and ``a_draw_issue``
   * - ``formal-draw-mul``
     - The next chunk is kicked off at the load of the last chunk too
     - Ends UNKNOWN in 7 s, and fails at step 11 as a bounded run, on the kick-off invariant. The
       unit test fails on ``kick_a`` and ``prep_busy_a``
   * - ``formal-draw-mul``
     - The wait state moves to the load without the next chunk being ready
     - Ends UNKNOWN in 6 s, and fails at step 10 as a bounded run, on the busy invariant. The unit
       test fails on ``prep_busy_a``
   * - ``formal-draw-mul``
     - The load moves to the unused eighth state
     - Ends UNKNOWN in 6 s, and fails at step 11 as a bounded run, on the state invariant. The unit
       test fails on ``state_known_a``
   * - ``formal-draw-mul``
     - The lookahead clears in a sweep cycle without an issue
     - Ends UNKNOWN in 6 s, and fails at step 12 as a bounded run, on the lookahead invariant. The
       unit test fails on ``lookahead_a``
   * - ``formal-draw-samp``
     - The control steps in a pipeline cycle without an offer
     - Ends UNKNOWN, the induction step fails on the held set
   * - ``formal-draw-mul``
     - The sweep step counter counts every sweep cycle, not only the advancing ones
     - Ends UNKNOWN, the induction step fails on the held sweep counters
   * - ``formal-draw-rm``
     - The codeword reader steps in every enabled cycle of a run
     - Ends UNKNOWN, the induction step fails on a codeword read in a wait
   * - ``formal-draw-rs``
     - The step position advances in a masked step without an offer
     - Ends UNKNOWN, the induction step fails on the held set
   * - ``formal-draw-cmp``
     - The drain count advances in every enabled drain cycle
     - Ends UNKNOWN, the induction step fails on the held set
   * - ``formal-draw-cmp``
     - The drain advances without a randomness offer
     - Ends UNKNOWN, which fails the target
   * - ``formal-cmp-keyport``
     - A time-out of 5 s in the task's options
     - Ends TIMEOUT, which fails the target
   * - ``formal-cmp-keyport``
     - Induction length 1 in place of 3
     - Ends UNKNOWN in 8 s (the induction step fails on seven assertions), which fails the target

The want faults change up to four lines each, and their bounded runs are 20 steps of the same
harness from reset. The multiplier's unit test was run on one case of ``dv/unit/mul/runs.txt`` for
each of its faults, with stalls for the withdrawn want and the control faults.

Testbench
---------

Every top-level test runs in ``tb_dpk_top``. The harness instantiates ``dpk_top`` with the register
driver, the AXI4 memory, the entropy source (or a scripted word list in its place), the key-port
consumer and every bound checker. The C reference model is always linked in over DPI, and its job
call passes each array one word per call. Tests are listed once, in the test list file of the
testbench, and each test's make target names its test with ``+test``.

Every completion record the testbench reads is checked by one scoreboard (``sb_check`` in
``dpk_tb_scoreboard.svh``). It takes the job's descriptor, parameter block and context, the memory
image the job reads, the entropy words it took and the record. It compares the record's status, tag,
opcode, context and descriptor index with the job, checks that the reserved bits are clear and that
the cycle count is nonzero and within the test's cycle budget, and counts the record for the PASS
line. Where a test gives them, the count must also be below the cycles from the doorbell to the
record write and not below the multiplier sweep of the job.

For a job that ends OK, the scoreboard runs the job once in the reference model, at the job's ring
position, window and entropy cutoff, and checks the following:

- The record equals the model's, apart from the cycle count.
- Every byte of the output buffers (ek and dk, the ciphertext, K) holds the model's value, a
  two-share buffer compared as share 0 xor share 1. Where the model writes nothing, a buffer that the
  test prefilled still holds its fill.
- No model write falls outside the job's buffers, a key generation writes exactly the ek and dk
  fields of its layout, and K is written in full.
- No fully written word of dk or K has a share equal to the other share or to the secret.
- seed_KEM and sigma of a key generation recombine to their entropy draws after the reseed.
- The key-port beats of the job match the model's in number, alternate share 0 and share 1, carry
  the job's context, differ from each other, recombine to the model's key and to the K buffers. No
  beat is sent without KEY_PORT.
- In the KEM tests, K share 0 is written before share 1 and both before the first key beat.

With ``+dump`` the scoreboard also writes each such job's inputs and outputs, which are recomputed
outside the simulator. ``kem_check.py`` and ``check_keygen.py`` recompute them with ``hashlib``, and
``kg_check.py`` follows the conformant parameter blocks through the Python reference.
``make test-kg-std``, part of ``make test``, recomputes in this way a key generation on the
standard's HQC-1 block. A test
passes only if the simulator exits 0, the testbench prints its PASS line and, where a dump is
written, the recomputation agrees.

The unit testbenches of dpk_host and dpk_cmp are kept. The dpk_host testbench runs the unit
against a scripted sequencer and DMA, which return every sequencer status and bus error at a chosen
cycle, and it checks each parameter-block rule and window fault with a block of its own. The
scripted sequencer also delivers the key. For an encapsulation or decapsulation it gives 32 key
bytes per share on the DMA's key strobe inputs and one key port beat per share, as KEY_MEM and
KEY_PORT ask. The bytes come in beats with partial, scattered and empty strobes, with the two shares
mixed, and every beat lands at least a cycle before the done. A test can set the bytes and beats of
each share, which is how ``unit_host_key`` makes each miscount. The scripted DMA fails any host
command that has ``key`` set. The real units do not produce these outcomes on demand at the top
level. The dpk_cmp testbench aborts the key-out command before and between the two shares, resets
with a beat on the key port and tampers padding bits and single words of the compare, which a
top-level decapsulation does not control.

Verilator
---------

``make vl-build`` builds ``tb_dpk_top`` in Verilator with ``--assert``, ``--coverage-line`` and
``--coverage-user``, and the testbench files carry no line coverage. The generated C++ is split into
files of about 20,000 statements in 16 groups. The code that runs every cycle is compiled with
``-O1`` and the constructors and reset code with ``-O0``. Against ``-O0`` throughout, this takes
about twice the compile CPU time and runs six to nine times faster (``top_keygen`` at 3,600 to
5,000 cycles per second of CPU against 580), which pays for itself within the first few tests.
The compile is a sub-make, so within a ``make -j`` it takes its jobs from the calling make. On its
own it runs at most four jobs. Large loops are kept rolled, and the build fails if the compiler
flags name the host's own instruction set.
Each ``make vl-test-top-NAME`` runs one test from random initial register state and writes its
coverage to ``build/cov/top-NAME.dat``. It passes on the same rule as in the simulator, the PASS
line must count at least one checked record for a test that runs jobs, and a dump, where the test
writes one, must pass its recomputation. ``VL_TOP_TESTS`` lists them all.

In Verilator each test runs in an initial block of its own, because a single block that called
every test made one C++ function of about 900,000 lines (Verilator inlines every task at each call).
The simulator keeps the single block, which leaves the random stream of each test as it was. Only
the tests listed with ``DPK_TEST`` in the test list are built in Verilator, and those listed with
``DPK_SIM_TEST`` run in the simulator alone.

Verilator starts every register from a random two-state value, so the testbench holds rst_n high
until 1 ns and then pulls it low, which gives the asynchronous resets an edge. The reset flag of
the register-port checker starts low from its declaration for the same reason.

Verilator accepts the sequence operators ``or``, ``within`` and ``[->N]`` without checking them.
No bound checker uses them. It also stops on a register that is set both by an ``initial`` and by
an ``always_ff`` block, and no checker does that.

Coverage
--------

``make coverage`` runs the unit testbenches and the top-level tests in Verilator with line, branch and
user coverage, merges the data of every run, and fails when the shipped RTL (``rtl/dpk.f`` without the
macro models) falls below 90% of its lines or 90% of its branches, when a data file or a report line is
missing or cannot be read, or when a cover point below has no hit. The figures are printed for each
unit and in total. Lines that cannot be reached are excluded in ``dv/cov/exclusions.txt``, each with
its reason. ``make coverage-lines`` takes the same runs and thresholds and reports the cover points
without failing on one with no hit. The exhaustive 4-bit SubModN runs are left out of the Verilator
runs, which take the full-width ones, because they take over 40 minutes there.

``make coverage`` runs in ``make ci``. On the final tree of release 1.2.4 the shipped design
reaches 4,973 of its 4,979 lines (99.9%) and 5,528 of its 5,534 branches (99.9%), and all 193 cover
points are hit, the three of ``top_alarm_clear`` among them. Every unit but dpk_host, dpk_cmp and the
sequencer is at 100% of both. The sequencer keeps the arms for an opcode without a program and for a
DMA window error in the middle of a job, which the admission checks rule out, a length code that no
step of the step ROM uses, and a stop that lands in the clear or flush cycles of the in-program
zeroization or in the cycle between two steps. dpk_host keeps an abort that lands in the cycle of
the buffer window check, and dpk_cmp the saturation of a pass's byte count, which a count off by
more than its width would need. They are left in the count rather than excluded.

Checkers on a gated clock skip the first tick after an asynchronous reset, because Verilator tests
``disable iff`` only at the property's clock ticks and a gated clock has none during the reset. An
attempt that began before the reset would otherwise be judged after it, which the language's
``disable iff`` forbids. The simulator gives the same results with and without the skip.

Verilator 5.052 counts no hit on a case item whose statement is a ``return`` from a function, so the
sequencer's functions assign a result in each item and return once at their end.

The cover points are bound into the units by the modules under ``dv/cov``, apart from the tampered
ciphertext classes, which only the testbench knows. They run in the simulator as well, but
are counted from the Verilator data only, because the simulator writes no coverage data.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 36 40 24

   * - Point
     - Event
     - Test
   * - ``cg_job.kind.<op>_<set>``
     - The sequencer starts a key generation, encapsulation or decapsulation at each of the six
       parameter sets (18 bins)
     - ``top_keygen`` and ``kem_op`` (one run per operation and set)
   * - ``cg_mul.lanes.lanes<C>``, ``cg_mul.lanes.lanes<C>_hiding``
     - A multiplication starts at 1, 2 and 4 lanes, with hiding off and on
     - ``unit_mul_product``, ``unit_mul_lanes4``, ``unit_mul_hiding_sweep``
   * - ``dpk_cov_submodn.cov_share_zero``, ``cov_share_top``
     - SubModN returns a rotation share of 0 and of n - 1
     - ``unit_conv_submodn``
   * - ``dpk_cov_samp.cov_block_exhausted``
     - Duplicates use up every stored sample of a squeezed block before the vector is complete, so
       another block is squeezed
     - ``unit_samp_rej``
   * - ``dpk_cov_mul_ctrl.cov_t1_last_wrap``
     - A hidden chunk starts at t1 = m - 1 and its second segment wraps to word 0
     - ``unit_mul_hiding_sweep`` (t1 = 15, j = 7)
   * - ``dpk_cov_kem.cov_tamper_<field>``
     - A decapsulation of each tampered ciphertext class ends with its record (last bit of u, last bit
       of v, the salt, a padding bit of u, v past the decoding radius)
     - ``kem_reject_one`` (one run per class)
   * - ``dpk_cov_top.cov_alarm_in_sweep``
     - The synchronized alarm rises between the setup and the end of a multiplier sweep
     - ``kg_alarm``, ``top_mul_sweep``
   * - ``dpk_cov_alarm_clear.cov_alarm_in_end_clear``, ``cov_alarm_in_end_sweep``,
       ``cov_alarm_in_end_flush``
     - The synchronized alarm rises in the clear, the sweep and the flush of the zeroization at a
       job's end, while that zeroization is still the job-end kind
     - ``top_alarm_clear``
   * - ``dpk_cov_top.cov_entropy_stall_in_sweep``
     - The PRNG asks for an entropy word that is not offered during a multiplier sweep
     - ``top_mul_stall``
   * - ``dpk_cov_dma.cov_reads_8``
     - Eight AXI4 reads are in flight
     - ``unit_dma_domains``, ``kem_reads``
   * - ``dpk_cov_host.cov_desc_ring_full``, ``cov_cpl_ring_full``
     - A context's descriptor ring and a context's completion ring are full
     - ``top_rings``, ``top_cpl_full``
   * - ``cg_record.status.<code>``
     - A completion record is written with each status code (OK, DESC, PARAM, WINDOW, BUS, ENTROPY,
       ABORT, ALARM, KEY). The point samples a 4-bit status, because KEY (8) does not fit in three
       bits
     - ``top_keygen``, ``top_desc_err``, ``top_param_err``, ``top_window``, ``top_bus_err``,
       ``top_entropy``, ``top_abort_run``, ``top_alarm_run``, ``top_key_status``
   * - ``cg_key_record.record.key``
     - A completion record is written with status KEY. The point is a covergroup because the jobs
       that give KEY are faulted and run with the assertions off, which in Verilator also switches
       off every cover property
     - ``top_key_status``
   * - ``dpk_cov_top.cov_reset_<traffic>``
     - ``rst_ni`` falls while a job runs, during the zeroization, with an AXI4-Lite write or read
       accepted and not answered, with AXI4 writes or reads outstanding, with a key beat offered and
       with the PRNG asking for entropy
     - ``top_reset``, ``top_reset_ports``
   * - ``dpk_cov_top.cov_first_<port>``
     - A request on AW, W, AR, the entropy port and the key port's ready in the first cycle after
       ``rst_ni`` rises
     - ``top_reset``, ``top_reset_ports``
   * - ``dpk_cov_cmp.cov_key_stall_share0``, ``cov_key_stall_share1``
     - The key consumer holds off a beat of share 0 and of share 1
     - ``unit_cmp``, ``top_keyport``
   * - ``dpk_cov_cmp.cov_select_<result>``
     - The select runs with both passes equal, with both not equal and with exactly one equal
       (3 bins)
     - ``unit_cmp`` (all three), ``kem_reject`` (the first two)
   * - ``dpk_cov_cmp.cov_reject_<cause>``
     - The select finds the word or byte count of pass A or of pass B off its latched length, or
       the K_bar or K' register loaded other than once (4 bins)
     - ``unit_cmp``

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv``, a one-line fault drawn from the
shipped RTL, to a copy of the tree and runs the row's test, which must fail. A mutant that builds
and passes its test survives, and the target fails unless every row is killed or waived in
``dv/mutants/waived.tsv``. A row is applied by matching its old text, so it follows its line when
the file is edited, and a row whose text is gone stops the run. Row M40 was drawn on the
sequencer's skip line, which changed when the key delivery count was added, so it left the table.
The draw script added one row on the changed line in its place, again M40 (``drop-not``, killed by
``test-kem-basic``).

A mutant stays waived only when an equivalence run proves that no output of its unit can differ. The
run is a SymbiYosys miter of the unit and a copy with the mutant applied by its old text, both read
by Yosys with ``read_slang``. Both copies take the same inputs, reset is held in the first cycle for
both, every other input is free, and every output is compared in every cycle. The proof must be
unbounded. ``make mutants-eq`` holds the run of each waived row and fails on a counterexample, an
undecided run or its time limit of 600 s. It runs in about 8 s on one core. The three rows first
waived by reading were each run as such a miter. M33 was proved equivalent and stays waived. M07 and
M18 gave counterexamples and left the waiver list, and new checks in their unit testbenches now kill
them.

.. list-table:: Waived and formerly waived mutants
   :header-rows: 1
   :widths: 8 22 35 35

   * - Mutant
     - Change
     - Run
     - Result
   * - M33
     - dpk_host_layout_check, reset value of ``layout_job_error_o`` 0 to 1
     - Miter of dpk_host_param_check, the smallest module above the mutated line whose outputs the
       rest of the host reads, because the layout check's own output differs in reset and is read
       only when the parameter check finishes. abc scorr followed by pdr (``make mutants-eq``,
       ``dv/mutants/eq/m33.sby``)
     - Proved equivalent without a depth bound, in about 7 s. The row stays waived
   * - M07
     - dpk_dma, reset value of ``alarm_seen_q`` 0 to 1
     - Miter of dpk_dma, which holds the mutated line, with the clock gate cell's latch kept and
       the clock modelled edge by edge. Bounded run of 8 steps with smtbmc and yices
     - Counterexample at step 5. With the unit enabled and the alarm low after reset, the mutant
       opens its clock gate, so ``m_axi_rready_o`` and ``m_axi_bready_o`` rise one cycle early. An
       alarm already high in the first enabled cycle starts no drain, and the read buffer RAMs keep
       their words. ``test-dma`` kills it with the alarm raised in reset (drain seen, read buffer
       RAMs zero, no request issued)
   * - M18
     - dpk_samp_barrett, reset value of ``carry_s3_q`` 0 to 1
     - Miter of dpk_samp, because the Barrett carry reaches ``samp_conv_red0_o.carry`` and
       ``samp_conv_red1_o.carry`` without a register. Bounded run of 20 steps with abc bmc3
     - Counterexample at step 4. After a start without a clear and two pipeline advances, the
       mutant drives the reduction carries high while their valid is low. ``test-samp`` kills it
       by checking that reset leaves every register of both Barrett pipelines at zero
