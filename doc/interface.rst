Dupion-KEM interface specification
==================================

Dupion-KEM is a first-order masked key-encapsulation engine with the structure of HQC. It runs key
generation, encapsulation and decapsulation, one job at a time, on behalf of sixteen job contexts.
Firmware places 128-byte descriptors in per-context rings in system memory and writes a doorbell
register. The block fetches each descriptor and the parameter block it names through its AXI4
manager, runs the job, writes the outputs and a completion record to memory, and raises its
interrupt. Secrets enter and leave as two Boolean shares in separate buffers. A shared secret can also
leave through the key port to a neighbouring cipher, still in two shares.

Masking follows "Sparse Secrets, Dense Problems: Efficiently Masking HQC in Hardware" (the masked
HQC paper below). The hash instances, domain bytes, code sizes and byte layouts are set per job. With
the conformant parameter blocks the outputs are those of the HQC standard (FIPS 207), checked by
interoperation with an independent implementation. Published known-answer files were not used. This
document gives everything that can be seen at
the ports, in the registers and in memory, so that a reference model and a testbench can be written
from it alone.

Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni`` and ``alarm_i``.

.. list-table:: Clock, reset, alarm and interrupt
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset, also ARESETn of both AXI interfaces
   * - ``alarm_i``
     - in
     - 1
     - Asynchronous alarm, active high, of any width, caught and synchronized inside the block
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active-high level

.. list-table:: AXI4-Lite subordinate (registers)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_awaddr_i``
     - in
     - 12
     - Write byte address
   * - ``s_axil_awprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata_i``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - Byte strobes, honoured per byte
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp_o``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr_i``
     - in
     - 12
     - Read byte address
   * - ``s_axil_arprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata_o``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - OKAY or SLVERR

.. list-table:: AXI4 manager (memory)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_awid_o``
     - out
     - 4
     - Write ID, ``{3'b000, share}``
   * - ``m_axi_awaddr_o``
     - out
     - 32
     - Write byte address, 8-byte aligned
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 3 (8 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR (``2'b01``)
   * - ``m_axi_awcache_o``
     - out
     - 4
     - Always ``4'b0010``
   * - ``m_axi_awprot_o``
     - out
     - 3
     - Always ``3'b000``
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata_o``
     - out
     - 64
     - Write data, zero while ``m_axi_wvalid_o`` is low
   * - ``m_axi_wstrb_o``
     - out
     - 8
     - Byte strobes of the written field on data beats (see Memory interface), ``8'h00`` on drained
       beats and while ``m_axi_wvalid_o`` is low
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bid_i``
     - in
     - 4
     - Write response ID
   * - ``m_axi_bresp_i``
     - in
     - 2
     - Write response, SLVERR or DECERR gives BUS
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_arid_o``
     - out
     - 4
     - Read ID, ``{3'b000, share}``
   * - ``m_axi_araddr_o``
     - out
     - 32
     - Read byte address, 8-byte aligned
   * - ``m_axi_arlen_o``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_arsize_o``, ``m_axi_arburst_o``, ``m_axi_arcache_o``, ``m_axi_arprot_o``
     - out
     - 3, 2, 4, 3
     - As on the write address channel
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - Read data handshake
   * - ``m_axi_rid_i``
     - in
     - 4
     - Read data ID, steers the beat to its share domain
   * - ``m_axi_rdata_i``
     - in
     - 64
     - Read data
   * - ``m_axi_rresp_i``
     - in
     - 2
     - Read response, SLVERR or DECERR gives BUS
   * - ``m_axi_rlast_i``
     - in
     - 1
     - Last beat of a burst

.. list-table:: Entropy and key ports
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``entropy_valid_i``, ``entropy_ready_o``
     - in, out
     - 1
     - Entropy word handshake
   * - ``entropy_data_i``
     - in
     - 64
     - Entropy word
   * - ``key_valid_o``, ``key_ready_i``
     - out, in
     - 1
     - Key share handshake
   * - ``key_data_o``
     - out
     - 256
     - One share of the shared secret K, byte i in bits [8i+7:8i]
   * - ``key_ctx_o``
     - out
     - 4
     - Context of the job that produced the key
   * - ``key_share_o``
     - out
     - 1
     - Share index of the beat

A valid/ready pair transfers on a rising edge of ``clk_i`` at which both are high. A source holds
its valid and data until the transfer, with the exception of the key port under abort and alarm.

Clock and reset
---------------

The block has one clock domain. Because of this, a reset of one domain alone is a pulse on ``rst_ni``
alone, and the testbench resets its memory model, register driver, entropy source and key sink with
it. ``rst_ni`` is the ARESETn of the AXI4-Lite and AXI4 interfaces, and the interconnect on both must
be reset together with the block.

Assertion of ``rst_ni`` acts at once. Its release is synchronized inside the block and takes effect two
rising edges of ``clk_i`` after ``rst_ni`` rises. Until then no port accepts a transfer. The ready
outputs (``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``, ``m_axi_rready_o``,
``m_axi_bready_o``, ``entropy_ready_o``) and the valid outputs (``s_axil_bvalid_o``,
``s_axil_rvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_arvalid_o``, ``key_valid_o``)
are low, and so is ``irq_o``. A request presented in the first cycle after reset is held by its
sender and accepted once the block has left reset.

A transaction in flight when reset is asserted is lost on both sides. An AXI4-Lite write or read that
was accepted before the reset gets no response. Outstanding AXI4 bursts are dropped, and the memory
model must discard them when it is reset. Entropy words and key beats not yet transferred are lost.
All registers return to their reset values.

After reset the sequencer zeroizes every internal RAM before it admits the first job, because a reset
can arrive in the middle of a job with secrets held inside. During this sweep global STATUS bit 3
(``ZEROIZING``) is set, registers can be read and written, and doorbells are recorded. Admission starts
once bit 3 clears. Tests must poll bit 3 rather than count cycles.

Registers
---------

The AXI4-Lite register space is 4 KB with 32-bit registers. Address bits [1:0] are ignored. Global
registers start at 0x000. Context c (0 to 15) has a block of registers at 0x100 + 0x40 * c.

.. list-table:: AXI4-Lite responses
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Result
   * - Read of a mapped register
     - OKAY with the register value
   * - Write to a read-write or write-action register
     - OKAY, bytes with WSTRB set are written
   * - Write to a read-only register
     - OKAY, ignored
   * - Read of an unmapped address
     - SLVERR with read data zero
   * - Write to an unmapped address
     - SLVERR, ignored

Unmapped addresses are 0x020 to 0x0FF, offsets 0x34 to 0x3F of each context block, and 0x500 to
0xFFF. The write address and write data may arrive in either order or together. A write takes effect
at the rising edge after its write handshake, which is the later of its AW and W handshakes. A read
accepted in the same cycle as a write to the same register returns the value before the write. Bits
that are not listed read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 16 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x44504B4D
     - Block identifier ("DPKM")
   * - 0x004
     - VERSION
     - RO
     - 0x00010001
     - [31:16] major, [15:0] minor
   * - 0x008
     - STATUS
     - RO
     - 0x00000008
     - See below
   * - 0x00C
     - ALARM_CLEAR
     - W1
     - 0x00000000
     - [0] writing 1 clears the alarm state if the synchronized ``alarm_i`` is low, otherwise the
       write is ignored. Reads as zero.
   * - 0x010
     - IRQ_STATUS
     - RO
     - 0x00000000
     - [15:0] bit c is set while context c's IRQ register is nonzero and its CTRL.IRQ_EN is 1.
       [16] alarm latched.
   * - 0x014
     - ENTROPY_CUTOFF
     - RW
     - 0x00000010
     - [7:0] repetition cutoff of the entropy health test. 0 and 1 act as 2.
   * - 0x018
     - RESEED_LIMIT
     - RW
     - 0x00009000
     - [15:0] PRNG steps between reseeds. 0 means no reseed within a job. The reset value, 36,864,
       is above the largest step bound of a four-lane multiplication (see Entropy port).
   * - 0x01C
     - KA_CTRL
     - RW
     - 0x00000000
     - [15:0] ENABLE, bit c admits known-answer descriptors of context c. [31] LOCK. While LOCK is
       0, a write sets the bytes of ENABLE and LOCK that WSTRB selects. While LOCK is 1, writes are
       ignored with an OKAY response, so the mask is frozen until reset. See Known-answer mode.

.. list-table:: Global STATUS fields
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Meaning
   * - 0
     - ALARM
     - Alarm latched. Set when the synchronized ``alarm_i`` is seen high, cleared by ALARM_CLEAR.
   * - 1
     - ALARM_IN
     - Synchronized level of ``alarm_i``
   * - 2
     - BUSY
     - A job has been admitted and its completion record is not yet written
   * - 3
     - ZEROIZING
     - The sequencer is clearing the RAMs after reset or after an alarm
   * - 11:8
     - ACTIVE_CTX
     - Context of the job in progress, zero while BUSY is 0

Context registers
~~~~~~~~~~~~~~~~~

Offsets are relative to 0x100 + 0x40 * c. Ring indices are 16 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - DESC_BASE
     - RW
     - 0
     - [31:7] descriptor ring base, 128-byte aligned. [6:0] read as zero.
   * - 0x04
     - DESC_SIZE
     - RW
     - 0
     - [15:0] descriptor ring entries. A ring needs at least 2 entries to be admitted.
   * - 0x08
     - DESC_TAIL
     - RW
     - 0
     - [15:0] producer index (doorbell), the next free slot, written by firmware
   * - 0x0C
     - DESC_HEAD
     - RO
     - 0
     - [15:0] consumer index, advanced by the block once a descriptor's fetch has ended
   * - 0x10
     - CPL_BASE
     - RW
     - 0
     - [31:4] completion ring base, 16-byte aligned. [3:0] read as zero.
   * - 0x14
     - CPL_SIZE
     - RW
     - 0
     - [15:0] completion ring entries. A ring needs at least 2 entries to be admitted.
   * - 0x18
     - CPL_TAIL
     - RO
     - 0
     - [15:0] producer index, advanced by the block after each completion record
   * - 0x1C
     - CPL_HEAD
     - RW
     - 0
     - [15:0] consumer index, written by firmware once it has read a record
   * - 0x20
     - WIN_BASE
     - RW
     - 0
     - [31:3] first byte of the context's address window. [2:0] read as zero.
   * - 0x24
     - WIN_END
     - RW
     - 0
     - [31:3] first byte past the window. [2:0] read as zero.
   * - 0x28
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] ABORT (write 1, clears itself), [2] IRQ_EN
   * - 0x2C
     - STATUS
     - RO
     - 0x00000004
     - See below
   * - 0x30
     - IRQ
     - W1C
     - 0
     - [0] DONE, set when a completion record has been written. [1] FAULT, set on a ring fault.

.. list-table:: Context STATUS fields
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Name
     - Meaning
   * - 0
     - RUNNING
     - The context's job has been admitted and its completion record is not yet written
   * - 1
     - PENDING
     - DESC_HEAD differs from DESC_TAIL
   * - 2
     - CPL_FULL
     - next(CPL_TAIL) equals CPL_HEAD and the completion ring has no free record
   * - 3
     - RING_FAULT
     - A ring fault disabled the context. Cleared by a CTRL write after which ENABLE is 1. A write
       that also sets ABORT leaves it set.
   * - 15:8
     - LAST_STATUS
     - Status code of the context's last completion record

Ring indices advance with next(i), which is 0 when i + 1 is at least the ring size and i + 1 otherwise.
With a ring size below 2, next(i) is always 0, which is why CPL_FULL reads 1 after reset.
DESC_HEAD and CPL_TAIL change only by reset and by the block. Ring registers should be
set up while ENABLE is 0 and the rings are empty. DESC_HEAD cannot reach a DESC_TAIL at or above
DESC_SIZE, and the context then stays pending until firmware corrects DESC_TAIL.

Jobs
----

Admission
~~~~~~~~~

A context is eligible when all of the following hold:

* CTRL.ENABLE is 1,
* DESC_HEAD differs from DESC_TAIL,
* DESC_SIZE and CPL_SIZE are both at least 2,
* the completion ring has a free record (STATUS.CPL_FULL is 0),
* the alarm is not latched and the sequencer is ready (no job running, ZEROIZING is 0).

The block admits one eligible context at a time, round robin. The search starts at the context after
the last one admitted, and at context 0 after reset. A context whose completion ring is full is
skipped and stays pending. No descriptor is lost and no error is raised.

Round robin bounds the wait. A context that stays eligible is admitted before more than 15
admissions of other contexts have taken place, counted from the first cycle in which it is eligible.
The testbench asserts this bound at every admission.

On admission the block snapshots the context's registers and the global ENTROPY_CUTOFF and
RESEED_LIMIT for the whole job. It then checks that the descriptor slot
[DESC_BASE + 128 * DESC_HEAD, +128) and the completion slot [CPL_BASE + 16 * CPL_TAIL, +16) both lie in
the window. If either does not, a ring fault is raised. Nothing is fetched, DESC_HEAD is unchanged,
ENABLE is cleared, STATUS.RING_FAULT and IRQ.FAULT are set, and no completion record is written.

Otherwise the descriptor is fetched as one 16-beat burst with ID 0. DESC_HEAD advances to
next(DESC_HEAD) when the fetch has ended, after its last beat or its error response. A SLVERR or
DECERR on this fetch ends the job with BUS, and its completion record carries tag and opcode zero
because the descriptor cannot be trusted.

The window check used everywhere is base <= addr and addr + bytes <= end, computed without
wrapping. A window with WIN_END at or below WIN_BASE contains nothing.

Admission checks
~~~~~~~~~~~~~~~~

The fetched descriptor goes through these checks in this order. The first that fails ends the job
with its status and no datapath activity, and a completion record is written.

1. DESC on the descriptor words.
2. WINDOW on the parameter block, [w1, w1 + 128).
3. The parameter block is fetched (16 words, ID 0). A bus error gives BUS.
4. PARAM on the parameter block and the descriptor flags together.
5. WINDOW on each buffer the opcode uses, with the lengths given below.

A job that passes them starts in the sequencer. Its first action is a PRNG reseed from 24 entropy
words.

Descriptor
~~~~~~~~~~

A descriptor is 128 bytes, 16 little-endian 64-bit words.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Word
     - Bits
     - Field
   * - w0
     - [7:0]
     - Opcode (1 key generation, 2 encapsulation, 3 decapsulation)
   * - w0
     - [15:8]
     - Flags, see below
   * - w0
     - [31:16]
     - Zero
   * - w0
     - [63:32]
     - Tag, copied to the completion record
   * - w1
     - [31:0]
     - Parameter block address
   * - w2
     - [31:0]
     - ek buffer address
   * - w3
     - [31:0]
     - dk share 0 buffer address
   * - w4
     - [31:0]
     - dk share 1 buffer address
   * - w5
     - [31:0]
     - Ciphertext buffer address
   * - w6
     - [31:0]
     - K share 0 buffer address
   * - w7
     - [31:0]
     - K share 1 buffer address
   * - w8
     - [31:0]
     - Supplied-input buffer address (known-answer mode)
   * - w1 to w8
     - [63:32]
     - Zero
   * - w9 to w15
     - [63:0]
     - Zero

.. list-table:: Descriptor flags (w0 bits [15:8])
   :header-rows: 1
   :widths: 12 20 68

   * - Flag bit
     - Name
     - Meaning
   * - 1:0
     - LANES
     - Multiplier lanes as a power of two, 0, 1 and 2 giving 1, 2 and 4 lanes. 3 is invalid.
   * - 2
     - HIDING
     - Two-segment randomized sweep in the multiplier
   * - 3
     - KEY_MEM
     - Write K as two shares to the buffers at w6 and w7
   * - 4
     - KEY_PORT
     - Send K as two shares through the key port
   * - 5
     - SUPPLIED
     - Known-answer mode: take the job's random inputs from memory (see Known-answer mode)
   * - 7:6
     - Zero
     -

The DESC check fails when any of these holds:

* the opcode is not 1, 2 or 3,
* LANES is 3,
* a zero field of w0 to w15 is nonzero,
* any of the address words w1 to w8 is not 8-byte aligned, whether the opcode uses it or not,
* key generation has KEY_MEM or KEY_PORT set,
* encapsulation or decapsulation has neither KEY_MEM nor KEY_PORT set,
* decapsulation has SUPPLIED set,
* SUPPLIED is set and bit c of KA_CTRL.ENABLE is clear, c being the job's context, with the value
  KA_CTRL holds when the check runs.

The buffers that an opcode uses, and the bytes checked against the window, are given in the next
table. A buffer is checked as [address, address + 8 * ceil(size / 8)), with the sizes ek_bytes,
dk_bytes and ct_bytes taken from the byte layout of the parameter block. Address words that the
opcode does not use are not checked against the window and are not accessed.

.. list-table:: Buffers
   :header-rows: 1
   :widths: 20 14 18 48

   * - Opcode
     - Buffer
     - Access
     - Bytes
   * - Key generation
     - ek
     - write
     - 8 * ceil(ek_bytes / 8)
   * -
     - dk share 0, dk share 1
     - write
     - 8 * ceil(dk_bytes / 8) each
   * - Encapsulation
     - ek
     - read
     - 8 * ceil(ek_bytes / 8)
   * -
     - ciphertext
     - write
     - 8 * ceil(ct_bytes / 8)
   * -
     - K share 0, K share 1
     - write
     - 32 each, only with KEY_MEM
   * - Decapsulation
     - ek
     - read
     - 8 * ceil(ek_bytes / 8)
   * -
     - dk share 0, dk share 1
     - read
     - 8 * ceil(dk_bytes / 8) each, of which the words holding seed_dk and sigma are read
   * -
     - ciphertext
     - read
     - 8 * ceil(ct_bytes / 8)
   * -
     - K share 0, K share 1
     - write
     - 32 each, only with KEY_MEM
   * - Key generation with SUPPLIED
     - dk share 0, dk share 1
     - read, then write
     - 8 * ceil(dk_bytes / 8) each. The words holding seed_KEM (and sigma when ks_std is 0) are
       read before any output is written
   * - Encapsulation with SUPPLIED
     - supplied share 0, supplied share 1 (w3, w4)
     - read
     - 8 * ceil(k / 8) each
   * -
     - supplied public (w8)
     - read
     - 8 * ceil(salt_bytes / 8)

Parameter block
~~~~~~~~~~~~~~~

The parameter block is 128 bytes, 16 little-endian 64-bit words, at an 8-byte aligned address.

.. list-table::
   :header-rows: 1
   :widths: 10 14 16 60

   * - Word
     - Bits
     - Name
     - Meaning
   * - w0
     - [15:0]
     - n
     - Ring length, vectors live in GF(2)[X]/(X^n - 1)
   * - w0
     - [23:16]
     - omega
     - Weight of x and y
   * - w0
     - [31:24]
     - omega_r
     - Weight of r1, r2 and e
   * - w0
     - [47:32]
     - l
     - Truncation length in bits
   * - w1
     - [23:0]
     - n_mu
     - Barrett constant, floor(2^24 / n)
   * - w1
     - [55:32]
     - threshold
     - Rejection threshold of the key sampler, n_mu * n
   * - w2
     - [7:0]
     - n1
     - Reed-Solomon code length in bytes
   * - w2
     - [15:8]
     - k
     - Message length in bytes
   * - w2
     - [23:16]
     - delta
     - Reed-Solomon correction capacity
   * - w2
     - [31:24]
     - rm_dup
     - Copies of each Reed-Muller codeword
   * - w2
     - [39:32]
     - field_poly
     - Low byte of the GF(2^8) field polynomial, x^8 implied
   * - w2
     - [45:40]
     - sigma_bytes
     - Length of sigma in bytes. 0 gives seed_bytes, the first release's length.
   * - w2
     - [48]
     - ks_std
     - Key schedule of the standard: seed_PKE and sigma from XOF(seed_KEM), then I(seed_PKE)
   * - w2
     - [49]
     - fw_be
     - SampleFixedWeightVect$ reads its 24-bit values big-endian
   * - w2
     - [50]
     - fw_chunk
     - SampleFixedWeightVect$ reads the stream in chunks of 3 * omega bytes, each vector from a new
       chunk
   * - w2
     - [51]
     - fwr_pad
     - Each vector of SampleFixedWeightVect takes a whole number of 64-bit stream words
   * - w3
     - [7:0], [15:8], [23:16], [31:24], [39:32]
     - dom_G, dom_H, dom_I, dom_J, dom_XOF
     - Domain bytes of the hash functions
   * - w3
     - [44:40]
     - hash_sha3
     - Padding suffix per hash, bit 0 G, 1 H, 2 I, 3 J, 4 XOF: 1 gives SHA3's suffix 01, 0 SHAKE's
       suffix 1111
   * - w3
     - [52:48]
     - hash_rate72
     - Rate per hash, bits as hash_sha3: 1 gives 72 bytes, 0 gives 136 bytes
   * - w4 to w11
     - byte j of the 64
     - g_j
     - Generator polynomial coefficient g_j for j < 2 * delta. g_(2 * delta) = 1 is implied.
   * - w12
     - [15:0]
     - order_h
     - Input order and domain position of H
   * - w12
     - [31:16]
     - order_g
     - Input order and domain position of G
   * - w12
     - [47:32]
     - order_j
     - Input order and domain position of J
   * - w12
     - [48]
     - dom_first_i
     - dom_I comes before seed_KEM
   * - w12
     - [49]
     - dom_first_xof
     - dom_XOF comes before the seed
   * - w13
     - [15:0]
     - off_seed_ek
     - Byte offset of seed_ek in ek
   * - w13
     - [31:16]
     - off_s
     - Byte offset of s in ek
   * - w13
     - [47:32]
     - ek_bytes
     - Size of the ek buffer in bytes
   * - w13
     - [53:48]
     - seed_bytes
     - Length of seed_KEM, seed_dk and seed_ek in bytes, and of sigma when sigma_bytes is 0
   * - w13
     - [60:56]
     - salt_bytes
     - Length of the salt in bytes
   * - w14
     - [15:0]
     - off_seed_dk
     - Byte offset of seed_dk in each dk share buffer
   * - w14
     - [31:16]
     - off_sigma
     - Byte offset of sigma in each dk share buffer
   * - w14
     - [47:32]
     - off_seed_kem
     - Byte offset of seed_KEM in each dk share buffer
   * - w14
     - [63:48]
     - dk_bytes
     - Size of each dk share buffer in bytes
   * - w15
     - [15:0]
     - off_u
     - Byte offset of u in the ciphertext
   * - w15
     - [31:16]
     - off_v
     - Byte offset of v in the ciphertext
   * - w15
     - [47:32]
     - off_salt
     - Byte offset of the salt in the ciphertext
   * - w15
     - [63:48]
     - ct_bytes
     - Size of the ciphertext buffer in bytes

Words w12 to w15 hold the byte layout, which is described under Byte layouts. Every other bit and
byte of w0 to w15 is zero, including generator bytes j >= 2 * delta. The PARAM check fails when any
of these rules is broken:

* 64 <= n <= 65535,
* n_mu * n <= 2^24 < (n_mu + 1) * n, and threshold = n_mu * n,
* 1 <= omega and 2 * omega + 64 <= 512,
* 1 <= omega_r and 3 * omega_r <= 512,
* 1 <= l <= n and l = n1 * 128 * rm_dup,
* n1 <= 128, 1 <= delta <= 32, 1 <= k <= 32 and n1 - k = 2 * delta,
* rm_dup >= 1,
* bit 0 of field_poly is set, and g_0 is nonzero,
* the reserved bits and bytes are zero,
* HIDING is not set when m = ceil(n/64) is below 16,
* 1 <= seed_bytes <= 32, 1 <= salt_bytes <= 16 and sigma_bytes <= 32,
* every field lies inside its buffer, offset + length <= size, with the field lengths of the Byte
  layouts table,
* no two fields of one buffer share a byte,
* ct_bytes <= 16384,
* in each of order_h, order_g and order_j the used positions hold every code of the hash exactly
  once and the unused positions are zero.

The weight rules follow from the 512-word coefficient RAM of each share. y and x take 2 * omega
words and their sampler keeps up to 64 spare samples after them. r2, e and r1 take 3 * omega_r
words and need no spare samples, because their sampler replaces a collision by the index itself.
They overwrite y, which is no longer needed when they are sampled.

The products and the field ends are compared at full width, so no rule passes by wrapping. A power of two n can never
pass, because its threshold n_mu * n is 2^24, which the 24-bit field cannot hold. Since n1 >= 3
follows from the other rules, l >= 384 and the smallest n that passes is 384.

The decoder finds the errors at the roots alpha^1 to alpha^(2 * delta) of the generator polynomial,
where alpha is the class of x in GF(2^8). The block does not check that g is that product or that
field_poly is primitive. With any other g, encapsulation still follows the definitions below, but
decapsulation of a valid ciphertext is not guaranteed to return K.

Completion record
~~~~~~~~~~~~~~~~~

Every fetched descriptor gets one completion record of 16 bytes at CPL_BASE + 16 * CPL_TAIL, written
as one 2-beat burst with ID 0. The address is fixed at admission. The record is written after the job
has stopped, its RAMs have been zeroized and the write responses of all its outputs have returned,
and after a decapsulation also once dpk_cmp, the DMA write buffers and the write aligner have been
cleared. At the second rising edge after the record's B handshake, CPL_TAIL advances to
next(CPL_TAIL), STATUS.LAST_STATUS takes the status and IRQ.DONE is set. The next admission follows
after that.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Word
     - Bits
     - Field
   * - w0
     - [31:0]
     - Tag from the descriptor
   * - w0
     - [39:32]
     - Status code
   * - w0
     - [47:40]
     - Opcode byte from the descriptor, as fetched
   * - w0
     - [51:48]
     - Context
   * - w0
     - [52]
     - SUPPLIED: the descriptor had SUPPLIED set and passed the DESC check
   * - w0
     - [63:53]
     - Zero
   * - w1
     - [31:0]
     - Cycles from admission to the cycle in which the job's status is fixed, saturating at
       0xFFFFFFFF
   * - w1
     - [47:32]
     - Descriptor index, the DESC_HEAD value the descriptor was fetched from
   * - w1
     - [63:48]
     - Zero

The status of a job that reaches the sequencer is fixed once the sequencer has stopped, cleared and
zeroized the job. The status of a job that ends at admission is fixed by the check or stop that ends
it. An alarm after that point can still change the status in the record, but not the cycle count.

A SLVERR or DECERR on the record write is a ring fault. CPL_TAIL, LAST_STATUS and IRQ.DONE are left
unchanged, ENABLE is cleared, and STATUS.RING_FAULT and IRQ.FAULT are set.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 38 42

   * - Code
     - Name
     - Cause
     - Effect
   * - 0
     - OK
     - Job finished
     - Outputs written, record written
   * - 1
     - DESC
     - Descriptor check failed
     - No datapath activity, record written
   * - 2
     - PARAM
     - Parameter check failed
     - No datapath activity, record written
   * - 3
     - WINDOW
     - A buffer or the parameter block is outside the window
     - No datapath activity at admission. A failure of the DMA's own check during the job stops the
       job before the access, then zeroize and record.
   * - 4
     - BUS
     - SLVERR or DECERR on the descriptor fetch, the parameter-block read or any beat of a job
     - The DMA command that met the error runs to its end, then the job stops before its next step,
       zeroize and record
   * - 5
     - ENTROPY
     - Entropy health test failed
     - The job stops, then zeroize and record
   * - 6
     - ABORT
     - CTRL.ABORT written while the context's job runs
     - The job stops, then zeroize and record. ENABLE is cleared.
   * - 7
     - ALARM
     - Alarm seen while the job runs or before its record is written
     - See Alarm
   * - 8
     - KEY
     - An encapsulation or decapsulation that would end with OK delivered other key words than the
       descriptor asked for (see Key delivery count)
     - Record written. The K buffers and the key port may have received part of a key or none, and
       firmware must not use any of it.

Only ABORT and ring faults clear ENABLE. After any other status the context goes on with its next
descriptor. A bus error does not cut the transfer that met it: the remaining bursts of that DMA
command are issued and written with their data, the error response is collected, and no later step
runs, so the output buffers of later steps stay unwritten. When a job stops early for any other
cause (ABORT, ENTROPY, ALARM), the DMA finishes its outstanding bursts as in the alarm drain (read
data discarded, remaining write beats sent with WDATA and WSTRB zero), and output buffers may be
partly written. If several stop causes are seen in the same cycle, the larger status code is
reported. A cause seen after the status is fixed does not change it, except an alarm, which
replaces the status of any record whose write response has not yet returned.

Key delivery count
~~~~~~~~~~~~~~~~~~

The block counts, for every job, the key bytes that the DMA writes to each K share buffer (the set
strobe bytes of the write beats of the key-buffer writes) and the beats that the key port hands over
in each share. At the end of an encapsulation or decapsulation whose status would be OK, each K
share buffer must have taken exactly 32 bytes with KEY_MEM and none without it, and the key port
exactly one beat of share 0 and one of share 1 with KEY_PORT and none without it. Any other count
turns the status into KEY. KEY never replaces another status, and neither count depends on the
result of a compare. Key generation delivers no key. Without a fault KEY does not occur: it shows
that a key step was skipped or cut short, or that a decapsulation's select did not complete exactly
once, and firmware must discard the K buffers and any key that the neighbouring cipher received for
the job.

Abort
~~~~~

Writing 1 to CTRL.ABORT always clears CTRL.ENABLE, also when the same write sets ENABLE. The abort
acts two cycles after its write handshake, and the block keeps the request until the job has
stopped. ABORT reads 1 only to a read whose AR handshake comes one cycle after the write handshake,
and 0 to every other read.

If the context's descriptor has been fetched and the job's status is not yet fixed when the abort
acts, the job stops and completes with ABORT. Otherwise the abort only clears ENABLE. The pending
descriptors then stay in the ring and no record is written, also when the context had just been
admitted and its descriptor was not yet fetched. Clearing ENABLE by a plain CTRL write lets a running
job finish and stops further admissions of the context.

A descriptor counts as fetched once the block has requested its fetch, even when the ARVALID of that
fetch, which rises two cycles after the request, comes after the abort has acted. Such a descriptor
is read in full and its job completes with ABORT. Apart from its completion record, an aborted job
raises no new ARVALID or AWVALID and takes no entropy word later than eight cycles after the write
handshake.

Memory interface
----------------

The AXI4 manager moves descriptors, parameter blocks, buffers and completion records. Each request
of a job is checked against the context's window before it is issued.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Attribute
     - Value
   * - IDs
     - ARID and AWID are ``{3'b000, share}``. Public data and the host's own accesses use ID 0,
       share-1 buffers use ID 1.
   * - Size and burst
     - AxSIZE 3 (8 bytes), INCR, 1 to 16 beats
   * - Cache and protection
     - AxCACHE ``4'b0010``, AxPROT ``3'b000``
   * - 4 KB boundary
     - No burst crosses a 4 KB boundary
   * - Reads in flight
     - Up to 8 read bursts, all of one ID
   * - Change of read ID
     - A read of the other ID is issued only after the last beat of all outstanding reads of the
       current ID, plus at least one idle cycle
   * - Write data between domains
     - WVALID low with WDATA and WSTRB zero for at least one cycle between a beat of ID 0 and a
       beat of ID 1
   * - Write strobes
     - On data beats, the strobes of the bytes that belong to the written field (``8'hFF`` on every
       beat of a field that starts and ends on a word boundary). Bytes outside the field are never
       written. Zero on drained beats.
   * - RREADY
     - A read is issued only when its buffer has room for the whole burst. RREADY therefore stays
       high while a read is outstanding, under zero-wait memory too.
   * - Responses
     - SLVERR and DECERR give BUS (or a ring fault on ring accesses). EXOKAY is treated as OKAY.

Responses of one ID return in order and responses of different IDs may interleave. W beats may
reach the memory before, with or after their AW handshake, as AXI4 allows. The memory model must
not assume an upper limit on outstanding write bursts.

Because the block keeps share domains apart in time only on its own outputs, the read data bus
between memory and the block carries both share domains at different times. An integrator who
needs that bus protected must make the interconnect return the bus to zero between bursts of
different IDs.

Entropy port
------------

The entropy port is used only while a job runs. ``entropy_ready_o`` is high when the PRNG wants a
word, and the transferred words are used in the order received. A job uses the words as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Job
     - Entropy words in order
   * - Any job that passes admission
     - e0 to e23, the PRNG reseed
   * - Key generation
     - e24 to e(24 + 2S) for seed_KEM with S = ceil(seed_bytes/8), then the next 2T + 1 words for
       sigma with T = ceil(sigma_bytes/8). With ks_std no words for sigma.
   * - Encapsulation
     - e24 to e(24 + 2W) for m with W = ceil(k/8), then the next ceil(salt_bytes/8) words for the
       salt
   * - Decapsulation, and any job with SUPPLIED
     - No draws

A secret of W words takes 2W + 1 consecutive words v_0 to v_(2W). Share 0 word j is v_j and share 1
word j is v_(W+1+j), and the secret's word j is v_j XOR v_(W+1+j). Word v_W is a spacer that only the
health test sees. It keeps the two shares of every word at least one entropy word apart, also for a
one-word secret (k <= 8). The salt takes its words as they come, word 0 first. Message m is the
first k bytes of its W words, seed_KEM the first seed_bytes bytes of its S words, sigma the first
sigma_bytes bytes of its T words and the
salt the first salt_bytes bytes of its words. Any further bytes are discarded.
Words are numbered from e0, the first word the job receives.

Further reseeds of 24 words each are taken when RESEED_LIMIT PRNG steps have passed since the last
one, at the next multiplier chunk boundary or at the start of the next step that uses the PRNG.
Before a multiplication starts, the sequencer also compares the steps left before RESEED_LIMIT
with an upper bound on the multiplication's steps,

  B = ceil(w / C) * (m + 16 + 5 * hiding) + 4 * C + 40,

where w is the weight of the sparse operand (omega or omega_r), C the lane count, m = ceil(n/64) and
hiding the descriptor's HIDING bit. The 16 covers the m + 12 cycles of a chunk and a margin of four
steps for the rejection sampling of s_A^(1). When fewer than B steps are left, the PRNG is reseeded
before the multiplier is started. A multiplication of more than RESEED_LIMIT steps still reseeds at
its chunk boundaries. Reseeds come after the draws in the table, consume words that only feed masks,
and so do not change any result. The entropy source in a test must supply words for as long as the
job asks.

The reset value of RESEED_LIMIT must be at least the largest B of a four-lane multiplication with
hiding over the three HQC parameter sets and the same sets with each weight raised by one, so that
no reseed falls inside a multiplication at the reset value. The largest B is that of r2 at
n = 57,637 with omega_r + 1 = 150, ceil(150/4) * (901 + 21) + 16 + 40 = 35,092 steps. The reset
value is 36,864, this bound rounded up to a multiple of 4,096.

Every PRNG step counts towards RESEED_LIMIT. The PRNG steps when a unit draws, and when a waiting
unit ends a step that the decoder holds. The Reed-Muller decoder draws 448 bits at a time, and only
in the cycles in which one of its gadgets works on data. It uses 444 of them, each in one gadget. It
takes a step in three such windows: bits 0 to 447 of the keccak field, then bits 448 to 799 of the
keccak field with the mul field and the 15 spare bits above it, then bits 0 to 447 of the sampling
field, whose draw steps the PRNG. Once the decoder has taken a window of a step, the keccak and mul
fields are withheld until the step ends, while the sampling field, which the first two windows leave
whole, stays offered.

A held step also ends at a draw of the sampling field by another unit, or in the first cycle in which
dpk_keccak or dpk_mul wants randomness. A unit wants randomness (``keccak_prng_want_o``,
``mul_prng_want_o``) in every cycle in which it would draw if its field were offered. The want is
low while the unit is disabled and depends on the unit's control state only, not on secret data.
The decoder's remaining windows of an ended step are discarded. The next step is offered from the
following cycle, so while the PRNG runs a want is met by its field in the same or the next cycle,
unless a reseed starts in that cycle. This bound holds for any order of the sequencer's steps. A
pause of the decoder holds its step as long as no other unit draws or wants. The sequencer does not
enable dpk_rm in a step that also enables dpk_keccak or dpk_mul.

At HQC-1 a decapsulation's decoder draws 6,448 times and ends 2,149 steps. The step it holds after
its last draw is ended by the first draw of dpk_rs.

The health test counts runs of identical consecutive words over all words a job receives, the spacer
words included. The run count restarts at each admission. When a run reaches max(ENTROPY_CUTOFF, 2)
words, the job stops with ENTROPY. Because of the spacer, every word is compared with the word before
it and the test never holds words of both share domains of a secret at once.

Key port
--------

With KEY_PORT set, an encapsulation or a decapsulation sends K through the key port in two beats.
With KEY_MEM also set, the first beat is offered after the write responses of both K buffers have
returned. A beat is transferred at a rising edge of ``clk_i`` at which ``key_valid_o`` and
``key_ready_i`` are both high. ``key_ready_i`` may be high before a beat is offered, and
``key_valid_o`` never waits for it.

.. list-table:: Key beats
   :header-rows: 1
   :widths: 12 14 46 28

   * - Beat
     - ``key_share_o``
     - ``key_data_o``
     - ``key_ctx_o``
   * - First
     - 0
     - Share 0 of K, byte i in bits [8i+7:8i]
     - Context of the job
   * - Second
     - 1
     - Share 1 of K, in the same layout
     - Context of the job

K is the XOR of the data of the two beats. An offered beat keeps ``key_valid_o``, ``key_data_o``,
``key_ctx_o`` and ``key_share_o`` unchanged until it is transferred. After the first transfer,
``key_valid_o`` is low and ``key_data_o`` is zero for at least one cycle before the second beat is
offered. The block takes exactly one such cycle when nothing stalls it. While ``key_valid_o`` is low,
``key_data_o``, ``key_ctx_o`` and ``key_share_o`` are zero, in reset and between jobs included. A
job cannot complete with OK before its second beat has been transferred, so a stalled consumer holds
the engine.

Key generation and jobs without KEY_PORT send no beat, and neither does a job that stops before
its key is formed. A second beat is only ever sent right after the first beat of the same job, so
the consumer pairs each share-1 beat with the share-0 beat just before it.

An abort or an alarm that stops the job withdraws a beat that has not been transferred.
``key_valid_o`` falls and ``key_data_o`` goes to zero without a transfer, once the engine has stopped
the job and before it zeroizes, and the job sends no further beat. Until then the offered beat can
still be transferred. Assertion of ``rst_ni`` withdraws a beat at once. A share-0 beat followed by
another share-0 beat belongs to a withdrawn key and must be discarded by the consumer.

A job that completes with OK has transferred both beats. A job that completes with ABORT or ALARM
may have transferred none, the first or both, because an abort or an alarm can still fix the status
after the second transfer. Firmware must treat the key of such a job as not delivered.

Interrupt
---------

``irq_o`` is high while IRQ_STATUS is nonzero, that is while some context c has IRQ[c] nonzero and
CTRL[c].IRQ_EN set, or while the alarm is latched. It is driven from a flop and follows IRQ_STATUS one
cycle later. Firmware clears IRQ bits by writing 1 to them. A W1C write and an event that sets
the same bit in the same cycle leave the bit set.

Operations
----------

Conventions
~~~~~~~~~~~

Byte strings are little-endian. A 64-bit word contributes its bytes 0 to 7 in order, byte b being bits
[8b+7:8b]. Bit i of a vector is bit (i mod 64) of word floor(i/64). A vector of n bits is held in
m = ceil(n/64) words and a vector of l bits in lw = l/64 words inside the block. In memory a vector
is packed into ceil(n/8) bytes (or l/8 bytes), bit i being bit (i mod 8) of byte floor(i/8) of its
field, and the block writes the bits at and above n of the last byte as zero. Products are in
GF(2)[X]/(X^n - 1) and sums are XOR.

SHAKE256(X, b) denotes the first b bytes of SHAKE256 over the byte string X. The table writes each
hash input in its default order with the domain byte last. Each hash is a Keccak-f[1600] sponge whose
padding suffix and rate the parameter block sets per hash (hash_sha3, hash_rate72): with both bits 0
it is SHAKE256 as written; hash_sha3 = 1 pads with SHA3's suffix (the bits 01, byte 0x06 before the
final bit) in place of SHAKE's 1111 (0x1F); hash_rate72 = 1 absorbs and squeezes 72 bytes per
permutation in place of 136. With hash_sha3 and hash_rate72 set, G and I are SHA3-512; with hash_sha3
set, H and J are SHA3-256. The output lengths stay those of the table, and a squeeze longer than the
rate runs the permutation between blocks as SHAKE does. Sigma is sigma_bytes long (seed_bytes when the
field is 0) wherever it is read, written, or absorbed into J. The parameter block sets the actual order
of the input fields of H, G and J and, for every hash, whether the domain byte comes first or last
(see Byte layouts). A hash absorbs its fields byte-exact and back to back, never a byte between
two fields of a buffer.

.. list-table:: Hash functions
   :header-rows: 1
   :widths: 18 82

   * - Name
     - Definition
   * - I
     - (seed_dk, seed_ek) = SHAKE256(seed_KEM || dom_I, 2 * seed_bytes), seed_dk being the first
       seed_bytes bytes. With ks_std the input is seed_PKE in place of seed_KEM.
   * - H
     - H(ek) = SHAKE256(seed_ek || s || dom_H, 32), over the fields as they were read or written
   * - G
     - (K, theta) = SHAKE256(H(ek) || m || salt || dom_G, 64), K being bytes 0 to 31
   * - J
     - K_bar = SHAKE256(H(ek) || sigma || u || v || salt || dom_J, 32)
   * - XOF
     - XOF(seed) = SHAKE256(seed || dom_XOF) as one continuous output stream. The seed is seed_ek or
       seed_dk (seed_bytes bytes) or theta (32 bytes).

Samplers
~~~~~~~~

SampleVect(seed_ek) gives h as the first 8m bytes of XOF(seed_ek), taken as m words, with the bits at
and above n cleared.

SampleFixedWeightVect$ gives y, and in key generation also x, from XOF(seed_dk). The stream is read 3
bytes at a time as a 24-bit little-endian value v (big-endian, the first byte most significant, when
fw_be is 1). When v < threshold, v mod n is an accepted sample,
otherwise v is rejected. y is the set of the first omega distinct accepted samples, a sample equal to
one already in y being skipped. x is the set of the next omega distinct accepted samples after the one
that completed y. The samples of x are distinct from each other but may equal samples of y.

With fw_chunk = 1 the stream is cut into chunks of 8 * ceil(3 * omega / 8) bytes. The values are
read from the first 3 * omega bytes of each chunk in order, and the bytes after them are unused. y
starts at the first chunk. x starts at the chunk after the one in which y was completed, so the rest
of that chunk is unused.

SampleFixedWeightVect gives r2, e and r1, in that order, from one continuous stream XOF(theta). Each
vector has weight omega_r and takes the next omega_r 32-bit little-endian words r_0 to r_(omega_r-1)
of the stream. For i = 0 to omega_r - 1, support[i] = i + ((r_i * (n - i)) >> 32), computed in 64
bits. Then for i = omega_r - 1 down to 0, if support[i] equals any support[j] with j > i, support[i]
becomes i. The vector has bit support[i] set for each i.

Both samplers compare candidates in banks of eight. Each candidate is resolved against the final
values of the bank members handled before it (the members above it in SampleFixedWeightVect),
including a member just replaced or accepted. The result is that of the sequential rules above.

SampleFixedWeightVect takes ceil(3 * omega_r / 2) 64-bit words of the stream. When 3 * omega_r is
odd, the upper four bytes of the last word are unused. With fwr_pad = 1 each vector starts at a new
64-bit word instead: each takes ceil(omega_r / 2) words, and when omega_r is odd the upper four bytes
of each vector's last word are unused, so the three vectors take 3 * ceil(omega_r / 2) words. The three vectors occupy 3 * omega_r
consecutive coefficient RAM words from the command's base, r2 first, and support[i] of a vector is
held at its word i. The sampler opens no comparison result and writes every word back, so its cycle
count and its RAM address sequence depend only on n, omega_r, the base and the timing of the stream
and of the randomness.

Codes
~~~~~

Encode(m) maps k bytes to an l-bit vector.

The Reed-Solomon code works over GF(2^8) with the polynomial x^8 + field_poly, bit t of a byte being
the coefficient of x^t. With m(x) = m_0 + m_1 x + ... + m_(k-1) x^(k-1) and
g(x) = g_0 + ... + g_(2delta-1) x^(2delta-1) + x^(2delta), the codeword is
c(x) = x^(2delta) m(x) + (x^(2delta) m(x) mod g(x)). Symbol i of the codeword is the coefficient of
x^i. Symbols 0 to 2 * delta - 1 are the parity bytes and symbols 2 * delta to n1 - 1 are the
message bytes m_0 to m_(k-1).

The Reed-Muller code RM(1,7) maps a byte b to 128 bits c_0 to c_127 with
c_j = b_7 XOR (b_0 AND j_0) XOR ... XOR (b_6 AND j_6), where b_t and j_t are bit t of b and of j.
Symbol i of the Reed-Solomon codeword is encoded into rm_dup copies, copy r occupying vector bits
128 * (i * rm_dup + r) to 128 * (i * rm_dup + r) + 127.

Decode(w) maps an l-bit vector to k bytes. For each symbol i the decoder sums the copies,
S_j = sum over r of bit 128 * (i * rm_dup + r) + j of w, takes the Hadamard transform
T[x] = sum over j of (-1)^popcount(x AND j) * S_j for x = 0 to 127, and subtracts 64 * rm_dup from
T[0]. The symbol is the smallest x at which the absolute value of T[x] is largest, with bit 7 set
when T[x] >= 0.

The Reed-Solomon decoder then takes these symbols r_0 to r_(n1 - 1) and computes, with t = delta and
all arithmetic in GF(2^8) as above:

1. Syndromes S_j = sum over i of r_i * alpha^((j + 1) * i), for j = 0 to 2t - 1.
2. The error locator by an inversionless Berlekamp-Massey run. Lambda and B are held as t + 1
   coefficients, of degree 0 to t, and start as Lambda = B = 1, with gamma = 1 and an integer
   kappa = 0. Iteration r, for r = 0 to 2t - 1, computes the discrepancy
   d = sum over j = 0 to min(r, t) of Lambda_j * S_(r - j) and replaces Lambda_j by
   gamma * Lambda_j + d * B_(j - 1) for j = 0 to t, where B_(-1) = 0. When d is nonzero and
   kappa >= 0, B takes the old Lambda, gamma becomes d and kappa becomes -kappa - 1. Otherwise B moves
   up one degree (B_j becomes B_(j - 1), B_0 becomes 0 and the old B_t is dropped) and kappa becomes
   kappa + 1.
3. The evaluator Omega_i = sum over j = 0 to i of Lambda_j * S_(i - j), for i = 0 to t - 1.
4. A search at every position i = 0 to n1 - 1. With beta = alpha^(-i), the decoder evaluates
   Lambda(beta), the derivative Lambda'(beta) = sum over odd j of Lambda_j * beta^(j - 1) and
   Omega(beta) = sum over j < t of Omega_j * beta^j. The error value is
   e_i = Omega(beta) * Lambda'(beta)^254, which is zero when the derivative is zero. Symbol i becomes
   r_i + e_i when Lambda(beta) = 0 and stays r_i otherwise.

Decode returns symbols 2t to n1 - 1 after step 4. With up to delta symbol errors these are the
message bytes. With more errors the result is exactly what the four steps give, which may differ from
the message in any byte. The final key does not depend on those bytes, because a message decoded
wrongly does not re-encrypt to the ciphertext. Every step runs in full for every received word, so the
decoder's cycle count and its register accesses depend on n1, k and delta only.

The parameter checks admit rm_dup from 1 to 170, because l = n1 * 128 * rm_dup cannot exceed 65535
and n1 is at least 3. The Reed-Muller decoder follows Decode(w) exactly for every rm_dup up to 255,
since the absolute value of T[x] never exceeds 64 * rm_dup.

Truncate(a, l) keeps bits 0 to l - 1 of a.

Key generation
~~~~~~~~~~~~~~

1. seed_KEM (seed_bytes) and sigma (sigma_bytes) are drawn from entropy as secrets of
   ceil(seed_bytes/8) and ceil(sigma_bytes/8) words.
2. (seed_dk, seed_ek) = I(seed_KEM).

With ks_std = 1, steps 1 and 2 follow the standard's key schedule instead:

1. seed_KEM (seed_bytes) is drawn from entropy as a secret. Sigma is not drawn.
2. seed_PKE is the first seed_bytes bytes and sigma the next sigma_bytes bytes of XOF(seed_KEM).
3. (seed_dk, seed_ek) = I(seed_PKE).

Steps 3 to 6 below are the same in both schedules, and seed_PKE, sigma and the seeds are held in two
shares in the scratch like every other seed. Decapsulation reads seed_dk and sigma from dk and rebuilds
no seed, so it is the same under both schedules.

3. y, then x, by SampleFixedWeightVect$ from XOF(seed_dk).
4. h = SampleVect(seed_ek).
5. s = x + h * y.
6. The outputs are written to their fields, the ek buffer first (seed_ek, then s), then dk share
   buffer 0 and then dk share buffer 1, each with its share of seed_dk, sigma and seed_KEM in that
   order.

The shares written are random, and only their XOR is defined. The bytes of the buffers outside these
fields are not written.

Encapsulation
~~~~~~~~~~~~~

Each field of ek is read exactly once per job, in the order of H. Its bytes are absorbed into H(ek)
while, on the same stream, s is written into every active dense RAM copy and seed_ek into the
scratch. The block keeps no other copy of ek, and a bus master that rewrites ek during the job
therefore changes nothing. The bits at and above n of the last byte of s enter H(ek) as read and are
cleared when s is written into the dense RAMs. A memory word that holds bytes of both fields is
fetched once for each field.

1. m (k bytes, secret) and the salt (salt_bytes bytes) are drawn from entropy, m first. In
   known-answer mode both are read from memory instead.
2. ek is read and H(ek) is computed.
3. (K, theta) = G(H(ek) || m || salt).
4. (r2, e, r1) = SampleFixedWeightVect(theta).
5. v = Encode(m) + Truncate(s * r2 + e, l) is written to the v field of the ciphertext.
6. h = SampleVect(seed_ek), which replaces s in the dense RAMs.
7. u = r1 + h * r2 is written to the u field.
8. The salt is written to the salt field.
9. K leaves as two shares, to the K buffers with KEY_MEM (share 0 buffer first) and then through the
   key port with KEY_PORT.

The accumulator holds one product at a time, so v is written out before h * r2 is computed.

Decapsulation
~~~~~~~~~~~~~

The ciphertext buffer, the fields seed_dk and sigma of both dk share buffers and the fields of ek are
each read once, in the order ciphertext, dk share 0, dk share 1, ek. The whole ciphertext buffer goes
word for word into an internal ciphertext RAM, from which u, v and the salt are taken. ek is read as
in encapsulation. u enters the product u * y with its bits at and above n cleared, while the compare
and J see all bits as read.

1. The ciphertext and the dk shares are read.
2. y by SampleFixedWeightVect$ from XOF(seed_dk), as in key generation, without x.
3. m' = Decode(v + Truncate(u * y, l)).
4. ek is read and H(ek) is computed, with s going into the dense RAMs in place of u.
5. K_bar = J(H(ek) || sigma || u || v || salt), with u, v and the salt taken from the ciphertext
   RAM exactly as read. K_bar is squeezed straight into its register in dpk_cmp.
6. (K', theta') = G(H(ek) || m' || salt). K' is squeezed straight into its register in dpk_cmp and
   theta' into the scratch.
7. (r2', e', r1') = SampleFixedWeightVect(theta').
8. v' = Encode(m') + Truncate(s * r2' + e', l) is compared with v over its l/8 bytes, by pass A and
   then by pass B.
9. h = SampleVect(seed_ek).
10. u' = r1' + h * r2' is compared with u over its ceil(n/8) bytes, by pass A and then by pass B, so
    a set bit at or above n in u is a mismatch.
11. The infective select forms K from K_bar, K' and the results of both passes in the output
    register of dpk_cmp.
12. Every RAM is zeroized: the dense, coefficient, accumulator and ciphertext RAMs, the scratch
    and the DMA read buffers.
13. K leaves from the output register, to the K buffers with KEY_MEM (share 0 buffer first) and then
    through the key port with KEY_PORT, provided the output register has taken exactly one complete
    select. Otherwise these steps deliver nothing and the record carries KEY.
14. dpk_cmp, the DMA write buffers and the write aligner are cleared, and the completion record is
    written.

Both passes read v' while the accumulator RAM still holds it, and u' in the same way, so the
accumulator is free for the next product once pass B has taken the last word of u'. Each pass has
its own difference registers, zero-test tree, masked AND accumulator and counters. Its accumulator
holds a sharing of 0, which means not equal, from the start of the job until the pass is
initialized ahead of the compare of v. The initialization sets it to a fresh sharing of 1 and
latches the lengths that the pass must see over v and u together, lw + m words and
l/8 + ceil(n/8) strobed bytes. Every compared byte then ANDs its masked equality into the
accumulator. At the select, a pass whose word count or strobed byte count differs from its latched
lengths counts as not equal, whatever its accumulator holds.

With e_A and e_B the masked results of the two passes (a sharing of 1 for equal) and
D = K' xor K_bar formed inside dpk_cmp, the select computes in shares

  K = K_bar xor (e_B and (e_A and D)) xor ((e_A xor e_B) and R),

where each AND is a registered masked gadget and R is 256 fresh bits drawn in every decapsulation,
whatever the results. The operands are wired to the K_bar and K' registers, and no address or
multiplexer chooses between them. Both registers are zero at the start of every decapsulation and
take one load each per job. A further load is refused, and when either register has not been loaded
exactly once at the select, K is XORed with R as well.

.. list-table:: Results of the select
   :header-rows: 1
   :widths: 25 25 50

   * - Pass A
     - Pass B
     - K in the output register
   * - equal
     - equal
     - K'
   * - not equal
     - not equal
     - K_bar
   * - equal
     - not equal
     - K_bar xor R
   * - not equal
     - equal
     - K_bar xor R

dpk_cmp counts the word loads of its output register, one for each word that the select writes
and one for each word loaded from the scratch, from zero at its clear. The key steps of the
decapsulation run only when the count is exactly 4, the four words of one complete select, and they
are passed over otherwise. dpk_cmp itself also offers no key word to the DMA and no beat on the key
port while the count is not 4. The count depends on the select's steps alone and never on the pass
results.

Without a fault both passes see the same words, so K is K' for a valid ciphertext and K_bar for a
tampered one. The results of the passes are never unmasked, and no register, port or status shows
them. A fault that the passes or the counts detect therefore shows to firmware only as a random key,
with status OK and no other sign in the completion record.

When the first write request of the K share 0 buffer is issued, or without KEY_MEM when the first
key beat is offered, every word of the dense, coefficient, accumulator and ciphertext RAMs and of
the scratch reads zero, and so do their read data outputs (see Power and observability for their
storage). When the
completion record is written, the DMA write buffers, the write aligner and every register of
dpk_cmp hold zero.

K_bar departs from Algorithm 1 of "Sparse Secrets, Dense Problems: Efficiently Masking HQC in
Hardware", which hashes theta' in place of the ciphertext. With theta', every tampered ciphertext
that decodes to the same m' under the same salt gets the same rejection key, so an attacker who adds
errors one at a time and watches when the key changes has a decoding oracle. Hashing the ciphertext
makes the rejection key of every distinct ciphertext unrelated to the others and to the valid key.

The dense RAM read addresses of the re-encryption depart from the rule that decapsulation makes the
same RAM address sequence for a valid and for a tampered ciphertext. Algorithm 2 of the same paper
reads each dense RAM copy at the word address given by share 0 of a support index after SubModN, and
the support indices of r2', e' and r1' come from theta'. A tampered ciphertext whose theta' differs
from that of the valid one, because its salt or its m' differs, therefore reads the dense RAMs at
other addresses. Share 0 is the support index minus a fresh s_A^(1), so each of these addresses is
uniform and independent of theta' (Lemma 1 of the paper, Section 3.5). Read addresses that stayed
the same for every theta' would need a multiplier other than that of Algorithm 2.

A mismatch is not reported, and the status is OK either way. Two decapsulations on the same ek, dk,
entropy words and port timing take the same number of cycles and make the same AXI requests,
whatever their ciphertexts. In every cycle each RAM sees the same chip select, write enable and
address in both, except the dense RAM read addresses while a multiplier step runs. A tampered
ciphertext c* and its valid twin therefore give the same RAM requests in every cycle, dense RAM reads
included. The valid twin is the ciphertext that encapsulation under ek produces from the m' that
decapsulation of c* decodes and from the salt of c*, so both have the same theta'.

Fault resistance
~~~~~~~~~~~~~~~~

The compare and the key select of a decapsulation are built to withstand an injected fault, such as
a clock or voltage glitch or a laser shot. The attack they stop makes the compare accept a tampered
ciphertext, so that the engine returns the key K' of the message m' that it decoded and becomes a
decryption oracle that recovers the secret key. With the design above, that attack needs at least
two well-placed faults in one decapsulation. The protection is always on, and a job without a fault
gives the same results as in release 1.1, in more cycles.

The model allows one fault in a job, of one of these kinds.

.. list-table:: Fault kinds
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Effect
   * - Flip
     - One bit of a register or wire is inverted for one cycle
   * - Stuck at 0, stuck at 1
     - One bit of a register or wire holds the value from a chosen cycle to the end of the job
   * - Skip
     - One microcode step of the decapsulation is passed over, and the sequencer goes on as if the
       step had run

.. list-table:: Places of flips and stuck bits
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Bits
   * - dpk_cmp
     - Every register and wire
   * - Inputs of dpk_cmp
     - The accumulator, ciphertext, Keccak and scratch streams into dpk_cmp, with their valid, last
       and strobe bits
   * - Scratch
     - The read and write selects of both scratch RAMs
   * - dpk_seq
     - The program counter, the step register and the command to dpk_cmp
   * - dpk_route
     - The selects of the streams into and out of dpk_cmp

Faults in any other place (the parameter registers, the multiplier, the decoders, Keccak, the PRNG
and the DMA among them), two or more faults in one job, and faults whose only effect is to delay a
job or hang it lie outside the model, and nothing is claimed for them.

The property is stated for a ciphertext whose re-encryption differs from it. For such a ciphertext,
no fault of the model makes an output of the job carry K', K' xor K_bar, m', theta' or a secret of
dk (seed_dk, sigma or seed_KEM). The outputs are the K share buffers, the key port and the
completion record. The job delivers K_bar, or K_bar hidden by fresh randomness, or no key at all
with the status KEY, and never a constant such as zero in place of the key.
K' xor K_bar counts as K', because an attacker learns K_bar of a tampered ciphertext from a
fault-free run of it. For a valid ciphertext a fault may change the key, which only denies service.

The parts of the design meet the model as follows. The passes take the shared input streams at
different times, so a transient on a stream reaches one pass only, and a stuck bit in the logic of
one pass cannot make the other find the inputs equal. A skipped initialization leaves its pass at
not equal, and a skipped or shortened compare step, an early last bit or a stuck strobe leaves a
count off its latched length. Both results are ANDed into the key one after the other, so no single register holds
a bit whose flip turns K_bar into K'. K_bar and K' never pass through the scratch. K' exists outside
dpk_cmp only in the Keccak state, until the next hash overwrites it. A skipped, cut-short or
repeated select, or a load enable of the output register stuck at either value, leaves the load
count off 4, so the key steps deliver nothing and the record carries KEY instead of the cleared
zeros. A skipped key step leaves the key words or port beats of the job short of what the
descriptor asked, which also gives KEY, so a K buffer's old contents are never reported as a fresh
key. The key steps read the key from the output register alone, after the zeroization, so a flipped
scratch or route select in those steps reads zeros or the selected key.
The final clear, and the clear of dpk_cmp at the start of every job, keep a key from reaching a
later job.

The second pass adds lw + m compared words to a decapsulation, 553 at HQC-1 and 1,801 at HQC-5.
Both passes and the select take their masks and R from the sampling field of the PRNG. At HQC-1
with four lanes and zero-wait memory, a decapsulation takes 44,456 cycles from
doorbell to completion at the reset value of RESEED_LIMIT, against 42,468 in release 1.1. A valid
and a tampered ciphertext still give the same cycles and the same RAM requests, under the address
rule above.

Internal storage
~~~~~~~~~~~~~~~~

The scratch holds every short value of a job in 8-byte slots, one scratch per share. A slot is reused
only once its value has been read for the last time. Public values sit in share 0 with share 1 zero.
In a decapsulation K_bar, K' and K are held in registers of dpk_cmp and never in the scratch.

.. list-table:: Scratch words
   :header-rows: 1
   :widths: 16 28 28 28

   * - Words
     - Key generation
     - Encapsulation
     - Decapsulation
   * - 0 to 3
     - seed_KEM
     - K
     - seed_ek
   * - 4 to 7
     - sigma
     - theta
     - sigma
   * - 8 to 11
     - seed_dk, then seed_ek from byte seed_bytes
     - unused
     - seed_dk
   * - 12 to 15
     - seed_ek (continued)
     - seed_ek
     - theta'
   * - 16 to 19
     - seed_PKE with ks_std, otherwise unused
     - m
     - m'
   * - 20 to 21
     - sigma with ks_std, from byte 128 + seed_bytes, otherwise unused
     - salt
     - unused
   * - 22 to 25
     - sigma with ks_std (continued), otherwise unused
     - H(ek)
     - H(ek)
   * - 26 to 29
     - unused
     - unused
     - unused

.. list-table:: RAM contents
   :header-rows: 1
   :widths: 22 78

   * - RAM
     - Contents
   * - Coefficient RAMs
     - y at word 0 and x at word omega in key generation. y at word 0 for u * y in decapsulation.
       r2, e and r1 at words 0, omega_r and 2 * omega_r in encapsulation and decapsulation.
   * - Dense RAMs
     - h in key generation. s, then h in encapsulation. u, then s, then h in decapsulation.
   * - Accumulator RAMs
     - One product at a time: s in key generation, v then u in encapsulation, v + u * y, then v',
       then u' in decapsulation.
   * - Ciphertext RAM
     - The ciphertext buffer of a decapsulation, from word 0

Byte layouts
------------

Parameter block words w12 to w15 place every field of ek, dk and the ciphertext at a byte offset in
its buffer and set the order in which each hash absorbs its fields. Buffer addresses stay 8-byte
aligned, while a field can start at any byte. Both dk share buffers use the same layout.

.. list-table:: Fields
   :header-rows: 1
   :widths: 18 16 22 44

   * - Buffer
     - Field
     - Offset
     - Length in bytes
   * - ek
     - seed_ek
     - off_seed_ek
     - seed_bytes
   * -
     - s
     - off_s
     - ceil(n/8)
   * - dk share 0, dk share 1
     - seed_dk
     - off_seed_dk
     - seed_bytes
   * -
     - sigma
     - off_sigma
     - sigma_bytes
   * -
     - seed_KEM
     - off_seed_kem
     - seed_bytes
   * - ciphertext
     - u
     - off_u
     - ceil(n/8)
   * -
     - v
     - off_v
     - l/8
   * -
     - salt
     - off_salt
     - salt_bytes

H(ek), K, theta and K_bar are 32 bytes and m is k bytes, whatever the layout. Vectors are packed as
given under Conventions. Bytes of a buffer that belong to no field are gap bytes. The block never
writes them and never absorbs them into a hash.

The block reads and writes the whole 8-byte words that hold a field. On a write the strobes are set
for the field's bytes only, so the first and last beat of a field that does not start or end on a
word boundary carry partial strobes. A word that holds bytes of two fields is read or written once
for each field.

A byte aligner in dpk_route shifts each field between these words and the sinks of its step. The
sequencer ends that step, or disables the route, only after the aligner's last word has been taken,
except in the drain of a job that stops early, whose clear in the next cycle discards the held word.

Hash input order
~~~~~~~~~~~~~~~~

Each of order_h, order_g and order_j is a 16-bit value. Bits [3p+2:3p] give the code of the field
absorbed at position p, for p = 0 to 4, and bit 15 set puts the domain byte before the first field
instead of after the last. Positions at and above the hash's field count are unused and must be zero.
dom_first_i and dom_first_xof do the same for I and XOF, which have a single input.

.. list-table:: Field codes
   :header-rows: 1
   :widths: 12 16 72

   * - Hash
     - Order
     - Codes
   * - H
     - w12 [15:0]
     - 0 seed_ek, 1 s
   * - G
     - w12 [31:16]
     - 0 H(ek), 1 m, 2 salt
   * - J
     - w12 [47:32]
     - 0 H(ek), 1 sigma, 2 u, 3 v, 4 salt

As an example, order_g = 0x8011 absorbs dom_G, then m, then salt, then H(ek).

Default layout
~~~~~~~~~~~~~~

The default layout stores the fields back to back in the order of the Fields table and puts every
domain byte last. With seed_bytes 32 and salt_bytes 16 it gives the following values.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Word
     - Value
   * - w12
     - 0x0000_4688_0088_0008
   * - w13
     - off_seed_ek 0, off_s 32, ek_bytes 32 + ceil(n/8), seed_bytes 32, salt_bytes 16
   * - w14
     - off_seed_dk 0, off_sigma 32, off_seed_kem 64, dk_bytes 96
   * - w15
     - off_u 0, off_v ceil(n/8), off_salt ceil(n/8) + l/8, ct_bytes ceil(n/8) + l/8 + 16

Known-answer mode
-----------------

A descriptor with the SUPPLIED flag takes from memory every value that the job would otherwise draw
from the entropy port, for known-answer and certification testing of the deterministic algorithms.
The PRNG that makes the masks is still reseeded from 24 entropy words at the start of the job and
whenever RESEED_LIMIT asks, as in any job.

.. list-table:: Supplied inputs
   :header-rows: 1
   :widths: 20 24 56

   * - Opcode
     - Value
     - Source
   * - Key generation
     - seed_KEM
     - Its field (off_seed_kem, seed_bytes) in dk share buffers 0 and 1 (w3, w4); the value is the
       XOR of the two shares
   * -
     - sigma, when ks_std is 0
     - Its field (off_sigma, sigma_bytes) in dk share buffers 0 and 1
   * - Encapsulation
     - m
     - Bytes 0 to k - 1 of supplied share buffers 0 and 1, at the addresses in w3 and w4
   * -
     - salt
     - Bytes 0 to salt_bytes - 1 of the supplied public buffer at the address in w8

Secret inputs come as two share buffers and are read through the DMA's split share buffers exactly
like dk in decapsulation: share 0's fields, then share 1's. They enter the scratch as the two shares
that were read, and the salt enters share 0. A key generation reads its supplied fields before it
writes any output, and then writes the dk fields as usual, so the dk share buffers hold shares of the
same seed_KEM (and sigma) afterwards. An encapsulation reads m share 0, m share 1 and the salt, in that
order, in place of the two entropy draws, and then goes on as usual. The supplied buffers get the
window check of the Buffers table. A bus error, ABORT or alarm during their read ends the job as it
would during the read of dk, and the split share buffers are zero afterwards. The supplied values are
zeroized with every other secret when the job ends.

KA_CTRL gates the mode. Bit c of KA_CTRL.ENABLE admits context c's SUPPLIED descriptors; it is 0 after
reset. Setting KA_CTRL.LOCK freezes ENABLE until reset. A descriptor with SUPPLIED set ends with DESC,
before its parameter block or any buffer is read, when its context's ENABLE bit is clear when the
check runs, and a decapsulation descriptor with SUPPLIED set ends with DESC whatever KA_CTRL holds.
Bit 52 of the completion record's w0 is set for every job whose descriptor had SUPPLIED and passed
the DESC check, whatever its status, so production firmware can tell such a job from any other even
when the lock was set while it ran.

Conformance with the HQC standard
---------------------------------

The first-release rules above follow Algorithm 1 of the masked HQC paper with the encodings that it
leaves open set by the parameter block. The HQC standard (FIPS 207, "HQC: Hamming Quasi-Cyclic
Key-Encapsulation Mechanism") fixes those encodings and differs in a few rules that the first-release
fields cannot express; each of those is a field above whose zero value keeps the first release. The
table gives each rule that the outputs depend on, the standard's form and the engine's setting. The
standard's rules were read from public descriptions of it (its key generation, encapsulation and
decapsulation algorithms, its sampling functions and its parameter table) and each was checked byte for
byte against the outputs of the independent implementation pqcrypto 1.0.0 (see the test plan,
Conformance); the standard's own text was not read.

.. list-table:: Standard rules
   :header-rows: 1
   :widths: 18 42 40

   * - Rule
     - FIPS 207
     - Engine
   * - Key schedule
     - seed_KEM of 32 bytes; seed_PKE and sigma are the first 32 and the next 16, 24 or 32 bytes
       (HQC-1, HQC-3, HQC-5) of XOF(seed_KEM); (seed_dk, seed_ek) = I(seed_PKE)
     - ks_std = 1, seed_bytes 32, sigma_bytes 16, 24 or 32
   * - XOF
     - SHAKE256 over the seed followed by the domain byte 1, one output stream per seed
     - hash bits 0, dom_XOF = 1, domain byte last
   * - H
     - SHA3-256(ek || 1), ek = seed_ek || s
     - hash_sha3 bit 1, dom_H = 1, default order
   * - I
     - SHA3-512(seed_PKE || 2), seed_dk the first 32 bytes and seed_ek the last 32
     - hash_sha3 and hash_rate72 bit 2, dom_I = 2
   * - G
     - SHA3-512(H(ek) || m || salt || 0), K the first 32 bytes and theta the last 32
     - hash_sha3 and hash_rate72 bit 0, dom_G = 0, default order
   * - J
     - SHA3-256(H(ek) || sigma || u || v || salt || 3)
     - hash_sha3 bit 3, dom_J = 3, default order
   * - SampleFixedWeightVect$
     - 24-bit big-endian values, rejected at and above floor(2^24 / n) * n, reduced mod n, a repeat
       skipped; each vector reads the stream in pieces of 3 * omega bytes, each piece taking a whole
       number of 8-byte stream words; y first, then x
     - fw_be = 1, fw_chunk = 1, threshold n_mu * n
   * - SampleFixedWeightVect
     - 32-bit little-endian words; r2, e and r1 in that order from XOF(theta), each vector taking
       4 * omega_r bytes rounded up to whole 8-byte words; the first release's support rule
     - fwr_pad = 1
   * - SampleVect
     - ceil(n/8) bytes of XOF(seed_ek), bits at and above n cleared
     - as the first release
   * - Codes
     - Reed-Solomon over GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1 and the generator with roots
       alpha^1 to alpha^(2 delta), parity first; RM(1,7) duplicated 3 (HQC-1) or 5 times
     - field_poly 0x1D, g_j of that product
   * - Formats
     - ek = seed_ek || s (2,241, 4,514, 7,237 bytes); dk = ek || seed_dk || sigma || seed_KEM
       (2,321, 4,602, 7,333 bytes); c = u || v || salt (4,433, 8,978, 14,421 bytes); K 32 bytes;
       salt 16 bytes; m 16, 24 or 32 bytes
     - the layouts below

The engine keeps ek in its public buffer and the secret part of dk in the two dk share buffers. A dk
conforms when ek followed by the XOR of the two dk share buffers equals the standard's dk. A
decapsulation never reads ek out of the dk buffers.

.. list-table:: Conformant parameter blocks
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - HQC-1
     - HQC-3
     - HQC-5
   * - n, omega, omega_r, l
     - 17669, 66, 75, 17664
     - 35851, 100, 114, 35840
     - 57637, 131, 149, 57600
   * - n_mu, threshold
     - 949, 16767881
     - 467, 16742417
     - 291, 16772367
   * - n1, k, delta, rm_dup
     - 46, 16, 15, 3
     - 56, 24, 16, 5
     - 90, 32, 29, 5
   * - field_poly, g
     - 0x1D, product of (x - alpha^i) for i = 1 to 2 delta
     - same
     - same
   * - dom_G, dom_H, dom_I, dom_J, dom_XOF
     - 0, 1, 2, 3, 1
     - same
     - same
   * - hash_sha3, hash_rate72
     - 0x0F, 0x05
     - same
     - same
   * - ks_std, fw_be, fw_chunk, fwr_pad
     - 1, 1, 1, 1
     - same
     - same
   * - seed_bytes, sigma_bytes, salt_bytes
     - 32, 16, 16
     - 32, 24, 16
     - 32, 32, 16
   * - w12
     - 0x0000_4688_0088_0008
     - same
     - same
   * - off_seed_ek, off_s, ek_bytes
     - 0, 32, 2241
     - 0, 32, 4514
     - 0, 32, 7237
   * - off_seed_dk, off_sigma, off_seed_kem, dk_bytes
     - 0, 32, 48, 80
     - 0, 32, 56, 88
     - 0, 32, 64, 96
   * - off_u, off_v, off_salt, ct_bytes
     - 0, 2209, 4417, 4433
     - 0, 4482, 8962, 8978
     - 0, 7205, 14405, 14421

The register header gives the three blocks as DPK_PARAM_HQC1_STD, DPK_PARAM_HQC3_STD and
DPK_PARAM_HQC5_STD, sixteen words each, generator bytes included.

Lanes and hiding
----------------

A descriptor asks for 1, 2 or 4 multiplier lanes and may ask for the hiding mode. Neither changes any
result, only the cycle count. LANES = 3 fails with DESC, and HIDING with m below 16 fails with PARAM,
because the sweep's jitter could then bring its second segment back to the start of the first.

The lane count holds for every multiplication of the job, with or without the inserted second sparse
vector. Each chunk takes one support pair per lane, and the last chunk fills the lanes it has no
pair for with dummy entries that read nothing. A lane that the job does not use is never enabled, and
its dense RAM copy is never selected.

Without hiding, the sweep of a chunk visits the m words of the rotated dense vector in order from
word 0. With hiding, each chunk draws a start t1 in [1, m - 1] and a jitter j in [0, 7] and splits its
sweep into two segments, one from word t1 up to word t2 - 1 and one from word t2 around to word
t1 - 1, where t2 = (t1 + floor(m/2) + j) mod m. In every cycle in which both segments can move, a
fresh random bit picks the one that moves. A segment that has finished leaves the other to move
alone. In both modes each dense word is read once, and each accumulator word is read and written
once, per sweep.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Mode
     - Cycles per chunk
   * - Without hiding
     - m + 12
   * - With hiding
     - m + 16, and any cycles spent waiting for select bits

The multiplier takes at most 81 random bits per cycle with or without hiding: 64 mask bits and 17
auxiliary bits. The auxiliary bits serve one consumer at a time, in this order of priority: SubModN
while conversions are in flight, the rejection sampling of s_A^(1), the rejection sampling of t1 and j
for the next chunk, and the refill of a 136-bit buffer of select bits, 17 bits at a time. With
hiding, a chunk starts only when its t1 and j are drawn and the buffer is full. Like the mask words,
these bits feed no result, so hiding changes only the cycle count.

Alarm
-----

``alarm_i`` is asynchronous. It sets a catch flop directly, without a clock edge, and a two-flop
synchronizer follows the catch flop. The alarm is seen two or three cycles after it rises, and no
minimum width applies. A pulse that falls before the next rising edge of ``clk_i`` is seen as well,
and a pulse that comes while the clock is stopped is seen two or three cycles after the clock
starts. The catch flop is cleared once the synchronized level is high and the input is low, so the
synchronized level falls three or four cycles after the input falls. A pulse that comes while the
synchronized level is high is part of the alarm already seen. When the alarm is seen:

* the alarm is latched (STATUS.ALARM, IRQ_STATUS bit 16, ``irq_o``),
* all units stop,
* the DMA drains its outstanding bursts, discarding read data and finishing write bursts in flight
  with WDATA zero and WSTRB zero,
* the RAMs, the scratch, the PRNG state, the Keccak state and the datapath registers are zeroized
  (STATUS.ZEROIZING),
* the key port drops its beat as described under Key port.

An alarm first seen from the start of the sweep at a job's end until the sequencer is ready again
lets that sweep finish, and the dense and ciphertext RAMs keep their public contents.

A job whose descriptor has arrived completes with ALARM. So does every job whose completion record
has not had its write response when the alarm is seen, including one that failed an admission
check. Its record is written to the slot fixed at admission once the drain is over and the
synchronized ``alarm_i`` is low again, and CPL_TAIL advances once. A descriptor whose 16 beats have
not all arrived when the alarm is seen stays in its ring. A beat has arrived once it has passed the
DMA's read buffer, at the fourth rising edge after its R handshake. The job of such a descriptor
ends without a record, DESC_HEAD keeps its value, and the descriptor runs after ALARM_CLEAR.
Admission is refused until ``alarm_i`` is low and firmware writes 1 to ALARM_CLEAR. Context
registers keep their values.

Ordering
--------

The table gives the outcome wherever two requests can meet on one register, address or resource.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Doorbell write to DESC_TAIL in the cycle the admission logic reads it
     - The order is free. A descriptor the admission misses is seen in a later round.
   * - ABORT and a completion of the same context in one cycle
     - The completion wins and the record keeps the job's own status. ENABLE is cleared.
   * - ABORT on a context with no running job
     - ENABLE is cleared, pending descriptors stay, no record is written
   * - ABORT and ENABLE set by the same CTRL write
     - ENABLE ends cleared
   * - Register write while a job runs
     - Takes effect for later jobs. The job keeps its admission snapshot of the window, the ring
       slot addresses and the global PRNG settings.
   * - KA_CTRL write in the cycle the DESC check of a SUPPLIED descriptor reads it
     - The order is free. Either way bit 52 of the record agrees with the status.
   * - Descriptor or parameter block rewritten in memory after admission
     - Both are read once, right after admission. A rewrite before its read is seen, a rewrite after
       it has no effect on the job.
   * - Input buffer rewritten in memory while the job runs
     - Each input is read once. A rewrite after its read has no effect, a rewrite before it is seen.
   * - Output buffers of one job overlapping each other
     - The order of their writes is free and the contents are not specified
   * - Buffers of two contexts overlapping
     - No isolation beyond the windows. Jobs run one after the other and a job's writes complete
       before its record, so a later job reads what an earlier one wrote.
   * - Alarm and a completion record write
     - A record whose write response has returned stands. Otherwise the record is written again with
       ALARM after the drain, once ``alarm_i`` is low.
   * - Reset and an outstanding AXI4 or AXI4-Lite transaction
     - Lost on both sides, an accepted AXI4-Lite write gets no response
   * - CPL_HEAD write and a completion in one cycle
     - Both take effect. The next admission uses the new CPL_HEAD and CPL_TAIL.
   * - ALARM_CLEAR while the synchronized ``alarm_i`` is high
     - Ignored, the alarm stays latched until a later ALARM_CLEAR with the input low
   * - ALARM_CLEAR in the cycle the synchronized ``alarm_i`` rises
     - The new alarm wins and the alarm stays latched
   * - W1C write to IRQ and a new event on the same bit in one cycle
     - The bit stays set
   * - AXI4-Lite read and write of one register in one cycle
     - The read returns the value before the write
   * - Several stop causes in one cycle
     - The larger status code is reported
   * - Alarm during the zeroization after reset
     - The alarm is latched, the zeroization completes, and admission waits for ALARM_CLEAR

Power and observability
-----------------------

With all rings empty, only the host logic and the reset and alarm synchronizers have enabled flops,
the PRNG does not step, no RAM has its chip select high and no gated clock has an edge. Two signals
in ``dpk_top`` show this to the idle test, ``seq_all_unit_en`` (one enable bit per unit under the
sequencer) and ``ram_any_cs`` (the OR of all RAM chip selects). Both are zero whenever no job runs
and no zeroization is in progress. The idle test checks them over 10,000 cycles.

Every unit under the sequencer runs on a gated clock of its own. The gates are instances of the
clock gate wrapper in ``rtl/lib``, which maps to the PDK's integrated clock gate cell. dpk_host,
dpk_seq, the register port and the reset and alarm synchronizers stay on the free-running clock,
because they must answer the register port and the alarm while no job runs. The RAMs run on the
route's clock, because every RAM port is driven through dpk_route and every step that selects a RAM
enables it. Each multiplier lane has a second gate behind the multiplier's own. The flops inside the
units keep their explicit enables.

.. list-table:: Clock gates
   :header-rows: 1
   :widths: 30 30 40

   * - Clock
     - Enable
     - Open in a cycle when
   * - dpk_prng, dpk_keccak, dpk_conv, dpk_samp, dpk_mul, dpk_rm, dpk_rs, dpk_cmp
     - the unit's bit of ``seq_all_gate_o``
     - the unit is enabled, or the job is drained, cleared or zeroized
   * - dpk_route and all RAMs
     - the route's bit of ``seq_all_gate_o``
     - as above
   * - multiplier lane r
     - bit r of ``seq_mul_lane_gate_o``
     - the multiplier is enabled and r is below the lane count, or the job is drained, cleared or
       zeroized
   * - dpk_dma
     - the DMA's gate flop, loaded from ``seq_dma_gate_next_o`` or the DMA's hold term
     - as above, or the DMA holds work
   * - each staged arithmetic share of a multiplier lane, behind the multiplier's gate
     - a flop beside the register, loaded from the result copy's own conversion or the clear
     - the cycle after the result copy took that register's own SubModN result, or one cycle after a
       clear or a chunk start zeroed the copy
   * - each share word of a PRNG secret draw slot, behind the PRNG's gate
     - a flop beside the register, loaded from the capture or the wipe of that slot
     - the cycle after a word of that share was taken for the slot, or the cycle after a clear or the
       slot's beat, which then loads zero

Each unit and lane enable is a flop in dpk_seq, loaded from the sequencer's next state, so a gate
is open in the first cycle of a step and stays open through the cycle of the unit's last update.
Drain, clear and zeroization open every gate, the lanes included, so that clears reach every flop.
The gates are also open for the zeroization after reset and after an alarm.

The staged arithmetic shares of the multiplier and the share words of the PRNG's secret draw slots
load from a bus that carries other shares of the same secret in other cycles. Each such register
therefore has its own gate, with the bus straight on its data input and no hold multiplexer, so that
no register input sees two of them. Every gate enable in the block is a single flop. Static timing of
the synthesized and the routed netlist traces each gate cell's enable back to one register through
buffers alone and applies the clock gating check of the constraints to it.

The DMA's gate enable is a single flop in dpk_dma on the free-running clock, so the gate cell never
sees a glitch. dpk_seq gives the DMA's next gate value on ``seq_dma_gate_next_o``, and the flop
loads the OR of that value and the DMA's hold term. The gate is therefore open in every cycle in
which the DMA's bit of ``seq_all_gate_o`` is high. The hold term keeps the gate open in the cycle
after one in which a command is offered or not yet complete, a burst or an address is outstanding,
either read buffer or either write buffer holds a word, a write response is pending, a completion
waits to be taken, a write word is offered, or a drain or its read buffer sweep runs. Because ek is
read at the absorb rate, the last burst of a read lands long before its buffer drains, and the gate
stays open until the last word has reached its sink. A host command waits one cycle for the gate to
open. While the gate is closed the DMA takes no command, stream word or bus response, and all its
ready outputs are low.

During a job the sequencer enables, step by step, only the units that the step uses, and only the
RAMs of the step have their chip select high. A lane that the descriptor does not ask for gets no
enable, and its dense RAM no chip select. A step enables dpk_prng only when one of its units draws
from it or it takes entropy words, the clear excepted. The bits of ``seq_all_unit_en`` are, from
bit 0 up, dpk_dma, dpk_prng, dpk_keccak, dpk_conv, dpk_samp, dpk_mul, dpk_rm, dpk_rs, dpk_cmp and
dpk_route. Every cycle of a job enables exactly the units of one row of the table below for its
operation, or none, and selects no RAM outside that row. A step may leave a RAM of its row
unselected. The testbench's step checker compares every cycle with this table.

.. list-table:: Units and RAMs of each step
   :header-rows: 1
   :widths: 16 26 30 28

   * - Operation
     - Step
     - Units enabled
     - RAMs that may be selected
   * - All
     - PRNG reseed
     - prng
     - none
   * - Key generation
     - Draw seed_KEM and sigma
     - prng, route
     - scratch
   * -
     - I(seed_KEM)
     - prng, keccak, route
     - scratch
   * -
     - y and x
     - prng, keccak, conv, samp, route
     - scratch, coefficient
   * -
     - h
     - prng, keccak, samp, route
     - scratch, dense of the active lanes
   * -
     - s = x + h * y
     - prng, conv, mul, route
     - coefficient, dense of the active lanes, accumulator
   * -
     - Write ek and dk
     - dma, route
     - scratch, accumulator
   * - Encapsulation and decapsulation
     - Draw m and salt (encapsulation only)
     - prng, route
     - scratch
   * -
     - Read ek and H(ek)
     - dma, prng, keccak, route
     - scratch, dense of the active lanes
   * -
     - G
     - prng, keccak, route
     - scratch, and the ciphertext in decapsulation
   * -
     - r2, e and r1
     - prng, keccak, conv, samp, route
     - scratch, coefficient
   * -
     - h
     - prng, keccak, samp, route
     - scratch, dense of the active lanes
   * -
     - s * r2 + e and h * r2 + r1
     - prng, conv, mul, route
     - coefficient, dense of the active lanes, accumulator
   * -
     - Encode
     - rm, rs, route
     - scratch, accumulator
   * -
     - Write the ciphertext fields and the K buffers (encapsulation only)
     - dma, route
     - scratch, accumulator
   * -
     - Key port (encapsulation only)
     - cmp, route
     - scratch
   * - Decapsulation
     - Read the ciphertext, seed_dk and sigma
     - dma, route
     - ciphertext, scratch
   * -
     - y
     - prng, keccak, conv, samp, route
     - scratch, coefficient
   * -
     - u into the dense RAMs
     - route
     - ciphertext, dense of the active lanes
   * -
     - u * y
     - prng, conv, mul, route
     - coefficient, dense of the active lanes, accumulator
   * -
     - v into the accumulator
     - route
     - ciphertext, accumulator
   * -
     - Reed-Muller and Reed-Solomon decode
     - prng, rm, rs, route
     - accumulator, scratch
   * -
     - J
     - prng, keccak, route
     - scratch, ciphertext
   * -
     - Squeeze of K_bar from J, or of K' and theta' from G, into dpk_cmp and the scratch
     - prng, keccak, cmp, route
     - scratch
   * -
     - Initialization and compare of passes A and B over v' and u'
     - prng, cmp, route
     - accumulator, ciphertext
   * -
     - Select K
     - prng, cmp, route
     - none
   * -
     - Clear of the unit registers before the key leaves
     - dma, route and every other unit that the operation uses but cmp
     - coefficient, accumulator, scratch
   * -
     - Zeroization before the key leaves
     - dma, route
     - every RAM, the dense RAMs of all four lanes included
   * -
     - Write the K buffers
     - dma, cmp, route
     - none
   * -
     - Key port
     - cmp, route
     - none
   * -
     - Clear of dpk_cmp, the DMA write buffers and the write aligner
     - dma, cmp, route
     - none
   * - All
     - Drain after an early stop
     - dma
     - none
   * -
     - Clear of the unit registers
     - dma, route and every other unit that the operation uses
     - coefficient, accumulator, scratch
   * -
     - Zeroization at job end
     - dma, route
     - coefficient, accumulator, scratch, and every RAM after an alarm seen earlier in the job, or
       at the end of the previous job after its sweep had ended

Key generation uses dpk_dma, dpk_prng, dpk_keccak, dpk_conv, dpk_samp, dpk_mul and dpk_route.
Encapsulation and decapsulation use every unit.

The zeroization can be checked through the simulation models of the RAMs. A testbench may read the
storage of the secret RAMs in ``dpk_top`` by these hierarchical names once a job's completion record
has been written, whatever its status, and in a decapsulation from the point at which its key
starts to leave (see Decapsulation):

.. list-table:: RAM storage for verification
   :header-rows: 1
   :widths: 30 70

   * - RAM
     - Storage of word a
   * - ``u_coef0``, ``u_coef1``
     - ``g_sliced.g_slice[0].u_macro.mem[a]`` (bits 7:0) and ``g_sliced.g_slice[1].u_macro.mem[a]``
       (bits 15:8), a < 512
   * - ``u_acc0``, ``u_acc1``
     - ``g_banked.g_bank[a / 64].u_macro.mem[a % 64]``, a < 1024
   * - ``u_scratch0``, ``u_scratch1``
     - ``g_flops.mem_q[a]``, a < 32
   * - ``g_dense[l].u_dense``, lane l < 4
     - ``g_banked.g_bank[a / 256].u_macro.mem[a % 256]``, a < 1024
   * - ``u_ct``
     - ``g_banked.g_bank[a / 256].u_macro.mem[a % 256]``, a < 2048

Every word of the coefficient and accumulator RAMs and of the scratch is zero at that point, and so
is the read data output of each of these RAMs (``rdata_o`` of the coefficient and scratch RAMs,
``rd_data_o`` of the accumulator RAMs). The dense and ciphertext RAMs hold public data. They are
cleared after reset, after an alarm except in the case that Alarm gives, and in a decapsulation
before its key leaves, so in a decapsulation their words and ``rdata_o`` are zero too from the
point at which the key starts to leave.
