The registers sit behind a 32-bit APB4 slave in the ``pclk`` domain. Addresses are byte addresses on the
12-bit ``paddr``, and every register is 32 bits wide at a multiple of 4. The slave has no wait states
(``pready`` is always high). Configuration is held in ``pclk`` and copied to the datapath as one set,
status and alarms are synchronized back, and the counters live in the datapath and are read through a
snapshot bank. The C header ``sw/kd_otne_regs.h`` carries the same names and offsets.

Access rules
~~~~~~~~~~~~

Only full-word writes are honoured. A write with any ``pstrb`` bit low changes nothing and gets
``pslverr``. ``pprot`` is ignored. Reserved bits read as zero and are ignored on write. A transfer gets
``pslverr`` in these cases, and then a write changes nothing and a read returns zero:

- an unmapped address, or an address that is not a multiple of 4
- a write to a read-only register or a read of a write-only one
- a refused command (see `Commands`_)
- a read of the counter bank while ``DP_READY`` is clear or ``CMD_BUSY`` is set (except the channel
  counters at 0x480 to 0x4BC)
- a refused access in the key-exchange channel window (see `Channel registers`_)
- any transfer while ``presetn`` is asserted

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4B444F54
     - Block identifier ("KDOT")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010002
     - Major version in bits 31:16, minor in bits 15:0
   * - 0x010
     - ``CTRL``
     - RW
     - 0x00000004
     - Modes, loopbacks and the active transmit slot (below)
   * - 0x014
     - ``LOF_THR``
     - RW
     - 0x0A080A08
     - ``SET`` (15:0) and ``CLR`` (31:16), LOF set and clear persistence in frames, 2568 each
   * - 0x018
     - ``LOM_THR``
     - RW
     - 0x0A080A08
     - ``SET`` (15:0) and ``CLR`` (31:16), LOM set and clear persistence in frames, 2568 each
   * - 0x01C
     - ``MISMATCH_LIMIT``
     - RW
     - 0x00000003
     - Bits 3:0, consecutive tag mismatches that return the receiver to Hunt. A value of 0 acts as 1
   * - 0x020
     - ``TX_AID``
     - RW
     - 0x00000000
     - Transmit association identifier
   * - 0x024
     - ``RX_AID``
     - RW
     - 0x00000000
     - Receive association identifier
   * - 0x030
     - ``CMD``
     - WO
     - none
     - Snapshot, key load and zeroize commands (below)
   * - 0x034
     - ``INJECT``
     - WO
     - none
     - Error insertion command (below)
   * - 0x040-0x05C
     - ``KEY0``-``KEY7``
     - WO
     - 0
     - Key staging, ``KEY0`` holds key bytes 0-3 with byte 0 in bits 31:24, ``KEY7`` bytes 28-31
   * - 0x060
     - ``LOAD_CTR_LO``
     - RW
     - 0x00000000
     - Bits 31:0 of the value carried by a key load
   * - 0x064
     - ``LOAD_CTR_HI``
     - RW
     - 0x00000000
     - Bits 63:32 of the value carried by a key load
   * - 0x070
     - ``STATUS``
     - RO
     - 0x00000000
     - Live status (below)
   * - 0x074
     - ``LANE_LOCK``
     - RO
     - 0x00000000
     - Bit ``p`` set while physical lane ``p`` (0 to 19) is locked
   * - 0x080
     - ``ALARM``
     - W1C
     - 0x00000000
     - Sticky alarms (below)
   * - 0x084
     - ``IRQ_EN``
     - RW
     - 0x00000000
     - Interrupt enable, one bit per ``ALARM`` bit
   * - 0x100-0x164
     - ``CNT_*``
     - RO
     - 0
     - Event counters in the snapshot bank (below)
   * - 0x180-0x1CC
     - ``PRBS_ERR0``-``PRBS_ERR19``
     - RO
     - 0
     - PRBS-31 bit errors of lane ``p`` at 0x180 + 4p, in the snapshot bank. The checker is
       self-synchronizing, so one line bit error counts three. The first two lane words after reset
       count nothing. Clearing ``PRBS_CHK_EN`` keeps the checker's history, so after a re-enable the
       first two words are compared with the pattern seen before and can count errors
   * - 0x1E0-0x1FC
     - ``TX_CTR0_LO`` to ``RX_FLOOR1_HI``
     - RO
     - 0
     - Transmit counters and receive replay floors in the snapshot bank (below)
   * - 0x200
     - ``TCM_CTRL1``
     - RW
     - 0x00000000
     - Modes and actions of TCM1 (below)
   * - 0x204
     - ``TCM_CTRL2``
     - RW
     - 0x00000000
     - Modes and actions of TCM2 (below)
   * - 0x208
     - ``TCM_CTRL3``
     - RW
     - 0x00000000
     - Modes and actions of TCM3 (below)
   * - 0x20C
     - ``TCM_CTRL4``
     - RW
     - 0x00000000
     - Modes and actions of TCM4 (below)
   * - 0x210
     - ``TCM_CTRL5``
     - RW
     - 0x00000000
     - Modes and actions of TCM5 (below)
   * - 0x214
     - ``TCM_CTRL6``
     - RW
     - 0x00000000
     - Modes and actions of TCM6 (below)
   * - 0x218
     - ``SM_TTI_CTRL``
     - RW
     - 0x00000000
     - SM trail trace TIM mode and action
   * - 0x21C
     - ``PM_TTI_CTRL``
     - RW
     - 0x00000000
     - PM trail trace TIM mode and action
   * - 0x220
     - ``TTI_ADDR``
     - RW
     - 0x00000000
     - Trail trace window address (below)
   * - 0x224
     - ``TTI_WDATA``
     - RW
     - 0x00000000
     - Byte for the next ``TTI_WRITE`` in bits 7:0
   * - 0x228
     - ``TTI_RDATA``
     - RO
     - 0x00000000
     - Result of the last ``TTI_READ``
   * - 0x22C
     - ``TTI_STATUS``
     - RO
     - 0x00000000
     - Trail trace valid bits and TIM per layer
   * - 0x230
     - ``TCM_STATUS1``
     - RO
     - 0x00000000
     - Live status of TCM1
   * - 0x234
     - ``TCM_STATUS2``
     - RO
     - 0x00000000
     - Live status of TCM2
   * - 0x238
     - ``TCM_STATUS3``
     - RO
     - 0x00000000
     - Live status of TCM3
   * - 0x23C
     - ``TCM_STATUS4``
     - RO
     - 0x00000000
     - Live status of TCM4
   * - 0x240
     - ``TCM_STATUS5``
     - RO
     - 0x00000000
     - Live status of TCM5
   * - 0x244
     - ``TCM_STATUS6``
     - RO
     - 0x00000000
     - Live status of TCM6
   * - 0x250
     - ``DM_RESULT1``
     - RO
     - 0x00000000
     - Delay measurement result of TCM1 in frames, bits 15:0
   * - 0x254
     - ``DM_RESULT2``
     - RO
     - 0x00000000
     - Delay measurement result of TCM2 in frames, bits 15:0
   * - 0x258
     - ``DM_RESULT3``
     - RO
     - 0x00000000
     - Delay measurement result of TCM3 in frames, bits 15:0
   * - 0x25C
     - ``DM_RESULT4``
     - RO
     - 0x00000000
     - Delay measurement result of TCM4 in frames, bits 15:0
   * - 0x260
     - ``DM_RESULT5``
     - RO
     - 0x00000000
     - Delay measurement result of TCM5 in frames, bits 15:0
   * - 0x264
     - ``DM_RESULT6``
     - RO
     - 0x00000000
     - Delay measurement result of TCM6 in frames, bits 15:0
   * - 0x270
     - ``TTI_ALARM``
     - W1C
     - 0x00000000
     - Sticky trail trace alarms
   * - 0x274
     - ``TTI_IRQ_EN``
     - RW
     - 0x00000000
     - Interrupt enable, one bit per ``TTI_ALARM`` bit
   * - 0x278
     - ``TCM_IRQ_EN``
     - RW
     - 0x00000000
     - Interrupt enable, one bit per ``TCM_ALARMk`` bit, for all six levels
   * - 0x280
     - ``TCM_ALARM1``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM1
   * - 0x284
     - ``TCM_ALARM2``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM2
   * - 0x288
     - ``TCM_ALARM3``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM3
   * - 0x28C
     - ``TCM_ALARM4``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM4
   * - 0x290
     - ``TCM_ALARM5``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM5
   * - 0x294
     - ``TCM_ALARM6``
     - W1C
     - 0x00000000
     - Sticky alarms of TCM6
   * - 0x300
     - ``CNT_TCM1_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM1, in the snapshot bank
   * - 0x304
     - ``CNT_TCM1_BEI``
     - RO
     - 0
     - Far-end BEI of TCM1, in the snapshot bank
   * - 0x308
     - ``CNT_TCM2_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM2, in the snapshot bank
   * - 0x30C
     - ``CNT_TCM2_BEI``
     - RO
     - 0
     - Far-end BEI of TCM2, in the snapshot bank
   * - 0x310
     - ``CNT_TCM3_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM3, in the snapshot bank
   * - 0x314
     - ``CNT_TCM3_BEI``
     - RO
     - 0
     - Far-end BEI of TCM3, in the snapshot bank
   * - 0x318
     - ``CNT_TCM4_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM4, in the snapshot bank
   * - 0x31C
     - ``CNT_TCM4_BEI``
     - RO
     - 0
     - Far-end BEI of TCM4, in the snapshot bank
   * - 0x320
     - ``CNT_TCM5_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM5, in the snapshot bank
   * - 0x324
     - ``CNT_TCM5_BEI``
     - RO
     - 0
     - Far-end BEI of TCM5, in the snapshot bank
   * - 0x328
     - ``CNT_TCM6_BIP``
     - RO
     - 0
     - Near-end BIP-8 violations of TCM6, in the snapshot bank
   * - 0x32C
     - ``CNT_TCM6_BEI``
     - RO
     - 0
     - Far-end BEI of TCM6, in the snapshot bank
   * - 0x330
     - ``CNT_TTI_ECC_CORR``
     - RO
     - 0
     - Corrected trail trace table words, in the snapshot bank
   * - 0x334
     - ``CNT_TTI_ECC_UNCORR``
     - RO
     - 0
     - Uncorrectable trail trace table words, in the snapshot bank
   * - 0x400
     - ``KEX_CTRL``
     - RW
     - 0x00000000
     - Channel transmit and receive enables (below)
   * - 0x404
     - ``KEX_TX_ID``
     - RW
     - 0x00000000
     - Channel identifier of the transmit direction, IV bits 95:64
   * - 0x408
     - ``KEX_RX_ID``
     - RW
     - 0x00000000
     - Channel identifier of the receive direction, IV bits 95:64
   * - 0x40C
     - ``KEX_CMD``
     - WO
     - none
     - Release of the read slot and channel zeroize (below)
   * - 0x410
     - ``KEX_SEND``
     - WO
     - none
     - Send the fill slot with its length and type (below)
   * - 0x414
     - ``KEX_TX_DATA``
     - WO
     - none
     - Next four bytes of the fill slot, first byte in bits 31:24
   * - 0x418
     - ``KEX_RX_DATA``
     - RO
     - 0x00000000
     - Next four bytes of the read slot, first byte in bits 31:24
   * - 0x41C
     - ``KEX_STATUS``
     - RO
     - 0x00000000
     - Live channel status (below)
   * - 0x420
     - ``KEX_RX_INFO``
     - RO
     - 0x00000000
     - Length and type of the message in the read slot
   * - 0x424
     - ``KEX_RX_SEQ_LO``
     - RO
     - 0x00000000
     - Bits 31:0 of the sequence number of the message in the read slot
   * - 0x428
     - ``KEX_RX_SEQ_HI``
     - RO
     - 0x00000000
     - Bits 63:32 of that sequence number
   * - 0x42C
     - ``KEX_TX_SEQ_LO``
     - RO
     - 0x00000000
     - Bits 31:0 of the sequence number the next accepted send takes
   * - 0x430
     - ``KEX_TX_SEQ_HI``
     - RO
     - 0x00000000
     - Bits 63:32 of that sequence number
   * - 0x434
     - ``KEX_RX_FLOOR_LO``
     - RO
     - 0x00000000
     - Bits 31:0 of the receive replay floor
   * - 0x438
     - ``KEX_RX_FLOOR_HI``
     - RO
     - 0x00000000
     - Bits 63:32 of the receive replay floor
   * - 0x43C
     - ``KEX_SLOTS``
     - RO
     - 0x00000000
     - State of every channel slot (below)
   * - 0x440
     - ``KEX_ALARM``
     - W1C
     - 0x00000000
     - Sticky channel alarms (below)
   * - 0x444
     - ``KEX_IRQ_EN``
     - RW
     - 0x00000000
     - Interrupt enable, one bit per ``KEX_ALARM`` bit
   * - 0x480
     - ``KEX_CNT_TX_SENT``
     - RO
     - 0
     - Messages sent, in the snapshot bank
   * - 0x484
     - ``KEX_CNT_RX_ACCEPTED``
     - RO
     - 0
     - Messages accepted, in the snapshot bank
   * - 0x488
     - ``KEX_CNT_DROP_FCS``
     - RO
     - 0
     - Frames dropped by their FCS, in the snapshot bank
   * - 0x48C
     - ``KEX_CNT_DROP_LEN``
     - RO
     - 0
     - Frames dropped by their length, in the snapshot bank
   * - 0x490
     - ``KEX_CNT_DROP_REPLAY``
     - RO
     - 0
     - Messages dropped as replays, in the snapshot bank
   * - 0x494
     - ``KEX_CNT_DROP_TAG``
     - RO
     - 0
     - Messages dropped by their tag, in the snapshot bank
   * - 0x498
     - ``KEX_CNT_DROP_OVERRUN``
     - RO
     - 0
     - Frames dropped for want of a free slot, in the snapshot bank
   * - 0x49C
     - ``KEX_CNT_DROP_ABORT``
     - RO
     - 0
     - Frames aborted, in the snapshot bank
   * - 0x4A0
     - ``KEX_CNT_RX_DROP_ECC``
     - RO
     - 0
     - Receive jobs dropped on a double error, in the snapshot bank
   * - 0x4A4
     - ``KEX_CNT_RX_DROP_KEY``
     - RO
     - 0
     - Receive messages dropped by a key change or zeroize, in the snapshot bank
   * - 0x4A8
     - ``KEX_CNT_TX_DROP_ECC``
     - RO
     - 0
     - Transmit messages dropped on a double error, in the snapshot bank
   * - 0x4AC
     - ``KEX_CNT_TX_LOST``
     - RO
     - 0
     - Transmit messages lost on the line side, in the snapshot bank
   * - 0x4B0
     - ``KEX_CNT_UNDERRUN``
     - RO
     - 0
     - Transmit underruns, in the snapshot bank
   * - 0x4B4
     - ``KEX_CNT_ECC_CORR``
     - RO
     - 0
     - Corrected slot RAM words, in the snapshot bank
   * - 0x4B8
     - ``KEX_CNT_ECC_UNCORR``
     - RO
     - 0
     - Uncorrectable slot RAM words, in the snapshot bank
   * - 0x4BC
     - ``KEX_CNT_REFUSED``
     - RO
     - 0
     - Refused data port writes and sends, in the snapshot bank

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bit
     - Field
     - Reset
     - Meaning
   * - 0
     - ``SECURE``
     - 0
     - Secure mode. When clear the payload passes in clear (bypass)
   * - 1
     - ``AIS_ON_FAIL``
     - 0
     - ODU-AIS on the client after a failed or undecrypted SMF
   * - 2
     - ``FEC_CORR_EN``
     - 1
     - FEC correction. Counting goes on when clear
   * - 3
     - ``PRBS_GEN_EN``
     - 0
     - PRBS-31 on every transmit lane instead of traffic. The pattern is x^31 + x^28 + 1 as in ITU-T
       O.150 but not inverted, and bit 15 of a lane word goes first
   * - 4
     - ``PRBS_CHK_EN``
     - 0
     - PRBS-31 checkers for the same pattern on the receive lanes
   * - 5
     - ``LPBK_NE``
     - 0
     - Near-end loopback, transmit lanes into the receiver
   * - 6
     - ``LPBK_FE``
     - 0
     - Far-end loopback, receive lanes back out on transmit
   * - 8
     - ``TX_SLOT``
     - 0
     - Requested active transmit key slot

The configuration registers (``CTRL`` to ``RX_AID``, and ``TCM_CTRL1`` to ``PM_TTI_CTRL``) are copied
to the datapath together. A write sets
``CFG_BUSY`` in ``STATUS`` and starts a request and acknowledge handshake that hands the whole set over
in one ``clk`` cycle. Writes during a handoff are taken and cause one more handoff when it completes,
so the datapath always ends up with the latest values. A handoff takes about ten ``pclk`` cycles
(``test-tb-regs`` sees ``CFG_BUSY`` on four back-to-back ``STATUS`` reads after one write).

Commands
~~~~~~~~

``CMD`` and ``INJECT`` share one handshake to the datapath. An accepted command sets ``CMD_BUSY`` in
``STATUS`` until the datapath has acknowledged it, and turns into a single ``clk``-cycle pulse there.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - ``SNAPSHOT``
     - Copy every counter into the snapshot bank in one ``clk`` cycle
   * - 1
     - ``SNAPSHOT_CLEAR``
     - The same copy, and every counter restarts from zero in that cycle. The increment of that cycle
       lands in the new count
   * - 2
     - ``KEY_LOAD``
     - Move the staged key and ``LOAD_CTR`` into slot ``KEY_SLOT`` of direction ``KEY_DIR``, or with
       ``KEY_CHAN`` into the channel key of direction ``KEY_DIR``
   * - 3
     - ``ZEROIZE``
     - Clear the key staging and ``LOAD_CTR`` at once, clear both slots of both directions, and
       zeroize the key-exchange channel
   * - 4
     - ``TTI_WRITE``
     - Write ``TTI_WDATA`` into the trail trace entry that ``TTI_ADDR`` names
   * - 5
     - ``TTI_READ``
     - Read the entry that ``TTI_ADDR`` names into ``TTI_RDATA``
   * - 6
     - ``TTI_VALIDATE``
     - Set the valid bit of the table and layer that ``TTI_ADDR`` names
   * - 7
     - ``TTI_INVALIDATE``
     - Clear that valid bit
   * - 8
     - ``KEY_DIR``
     - 0 for transmit, 1 for receive (key load only)
   * - 9
     - ``KEY_SLOT``
     - Slot 0 or 1 (key load only)
   * - 10
     - ``DM_START``
     - Start a delay measurement on level ``DM_LEVEL``
   * - 11
     - ``KEY_CHAN``
     - The key load targets the key-exchange channel (key load only, ``KEY_SLOT`` is then ignored)
   * - 14:12
     - ``DM_LEVEL``
     - Level 1 to 6 (delay measurement start only)

Exactly one of ``CMD`` bits 7:0 and 10 must be set. ``INJECT`` takes any nonzero combination of the
bits below, and each bit set gives one pulse to its unit, all in the same ``clk`` cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Field
     - Effect
   * - 0
     - ``SM_BIP``
     - The next transmitted SM BIP-8 byte is inverted
   * - 1
     - ``FEC_SYM``
     - One symbol is corrupted after the FEC encoder
   * - 2
     - ``TAG``
     - The next transmitted tag is corrupted
   * - 3
     - ``LRX_ECC_SINGLE``
     - One single-bit error in a deskew buffer word
   * - 4
     - ``LRX_ECC_DOUBLE``
     - One double-bit error in a deskew buffer word
   * - 5
     - ``FDEC_ECC_SINGLE``
     - One single-bit error in a decoder row buffer word
   * - 6
     - ``FDEC_ECC_DOUBLE``
     - One double-bit error in a decoder row buffer word
   * - 7
     - ``STX_ECC_SINGLE``
     - One single-bit error in the next valid word of the transmit security delay buffer
   * - 8
     - ``STX_ECC_DOUBLE``
     - One double-bit error in the next valid word of the transmit security delay buffer
   * - 9
     - ``SRX_ECC_SINGLE``
     - One single-bit error in the next valid word of the receive security delay buffer
   * - 10
     - ``SRX_ECC_DOUBLE``
     - One double-bit error in the next valid word of the receive security delay buffer
   * - 11
     - ``TTI_ECC_SINGLE``
     - One single-bit error in the word stored by the next ``TTI_WRITE``
   * - 12
     - ``TTI_ECC_DOUBLE``
     - One double-bit error in the word stored by the next ``TTI_WRITE``
   * - 18:13
     - ``TCM_BIP``
     - One bit per level (bit 13 is TCM1): the next BIP-8 byte that the level source writes is
       inverted
   * - 19
     - ``KEX_TAG``
     - The tag of the next channel message to finish its transmit job leaves with bit 0 of its first
       byte inverted
   * - 20
     - ``KEX_TX_ECC_SINGLE``
     - One single-bit error in the next word written into the channel transmit slot RAM
   * - 21
     - ``KEX_TX_ECC_DOUBLE``
     - One double-bit error in the next word written into the channel transmit slot RAM
   * - 22
     - ``KEX_RX_ECC_SINGLE``
     - One single-bit error in the next word written into the channel receive slot RAM
   * - 23
     - ``KEX_RX_ECC_DOUBLE``
     - One double-bit error in the next word written into the channel receive slot RAM

A deskew buffer error (bits 3 and 4) goes into the next word written for physical lane 0 once lane
alignment is declared, and it is counted when that word is read. If lane alignment ends before then,
the error goes into a later word again, so each insertion counts exactly once, however long the lanes
take to align. A double error waits until a single error inserted before it has been counted. An
uncorrectable word leaves as read, so the FEC decoder corrects or marks its bytes as it does for line
errors.

The channel bits (23:19) act in ``pclk`` in the cycle in which the ``INJECT`` write is accepted, while
the other bits of the same write take the handshake as usual. An ``INJECT`` that carries channel bits
only starts no handshake and leaves ``CMD_BUSY`` clear, while one with any other bit sets it. The channel's rules for these errors are in the specification's section on the key-exchange channel.

A write to ``CMD`` or ``INJECT`` is refused with ``pslverr`` and has no effect when:

- ``CMD_BUSY`` is set (the previous command is still in flight)
- ``DP_READY`` is clear (the datapath is in reset or has just left it)
- ``CMD`` has none or more than one of bits 7:0 and 10 set, or ``INJECT`` is zero in bits 23:0
- a trail trace command while ``TTI_ADDR`` names no entry: ``TABLE`` 3, layer 1 (PM) of the
  transmit table, or a byte above 31 of the expected table
- ``TTI_WRITE``, ``TTI_VALIDATE`` or ``TTI_INVALIDATE`` of table 2 (the accepted traces are read-only)
- ``DM_START`` with ``DM_LEVEL`` 0 or 7, for a level whose ``TCM_CTRLk.DM_MODE`` is not originate
  or whose ``TCM_STATUSk.DM_RUNNING`` reads set, or while ``CFG_BUSY`` is set, because the datapath
  may still hold the old ``DM_MODE`` until the handoff lands
- a transmit key load names the slot shown in ``TX_SLOT_ACTIVE`` while that slot is ready (an empty
  active slot, after zeroize or a datapath reset, can be loaded)
- a transmit key load names the other transmit slot while ``TX_SLOT_DRAIN`` is set
- a key load names a direction whose ``TX_KEY_BUSY`` or ``RX_KEY_BUSY`` is set

A receive key load is never refused for its slot, because the far end picks the slot in use.

A channel key load (``KEY_LOAD`` with ``KEY_CHAN``) never reaches the datapath. It is carried out in
``pclk`` in the cycle in which it is accepted, does not set ``CMD_BUSY`` and is not refused for
``CMD_BUSY``, ``DP_READY``, ``TX_SLOT_DRAIN`` or the traffic key busy bits. Like any key load it
clears the staging and ``LOAD_CTR`` in that cycle. It is refused only when ``CMD`` has other command
bits set, as above, or when it is a transmit channel load (``KEY_DIR`` 0) while any of these holds:

- a transmit channel slot is ``QUEUED``, ``READY`` or ``WIRE`` (``KEX_STATUS.TX_QUEUED`` is not zero)
- ``KEX_STATUS.TX_KEY_BUSY`` is set
- ``KEX_STATUS.ZEROIZE_BUSY`` is set

A receive channel load is never refused.

A transmit slot stays in use after a switch away from it. ``TX_SLOT_ACTIVE`` turns to the new slot at
the header in frame 14, but the SMF in progress is still encrypted under the old slot and its tag goes
out in frames 0 and 1 of the next SMF. ``TX_SLOT_DRAIN`` is set while the slot that is not active still
carries any of these:

- a header that names it
- an SMF under it at the input of the security unit or in its delay line
- the GHASH of an SMF under it, or the tag of such an SMF that has not been sent yet

The datapath clears the bit in the ``clk`` cycle after the word that carries the last tag bytes (word
306 of frame 1, in the fourth row) has left the security unit, and ``STATUS`` shows it two or three
``pclk`` cycles later. From the first access that reads it clear, the old slot can be loaded. An SMF
under the old slot that ends without a tag (a break, an uncorrectable delay buffer word, secure mode
cleared or a zeroize) frees the slot once its last word has left. For example, after a switch from slot
0 to slot 1 requested in SMF 7, the header in frame 14 of SMF 7 names slot 1, SMF 7 is the last under
slot 0, and slot 0 can be loaded from late in frame 1 of SMF 8. Loads of slot 0 in frames 14 and 15 of
SMF 7 and in frames 0 and 1 of SMF 8 are refused.

``ZEROIZE`` clears keys only. The transmit counters and receive floors keep their values, and a snapshot
after a zeroize still reads them in ``TX_CTR0`` to ``RX_FLOOR1``. This is safe because no SMF is
encrypted or decrypted under an empty slot, so the kept values are never used as they stand, and the
next load of a slot sets its counter or floor from ``LOAD_CTR``. Keeping them lets software read the
last counter and floor and give them back when it loads the same key again, so that no counter repeats
under that key and a recorded SMF still fails the replay rule. A datapath reset, unlike a zeroize,
clears them.

Keys
~~~~

A key is written into ``KEY0`` to ``KEY7``, which never read back (a read gets ``pslverr`` and zero).
The ``KEY_STAGED`` field of ``STATUS`` shows which of the eight words were written since the staging
was last cleared, so software can check the staging without seeing the key. An accepted key load copies
the staging and ``LOAD_CTR`` into the handoff register that drives the datapath, and clears the staging
and ``LOAD_CTR`` in the same ``pclk`` cycle. The handoff register holds the key only until the datapath
acknowledges the load, about four ``pclk`` cycles after it was accepted. It belongs to the datapath's
reset domain, so a management reset in between neither clears it early nor keeps it longer. The
datapath takes its own copy when the command arrives, drives it on ``key_ld_key`` from the cycle
before the load pulse to the cycle after it, and then clears it. A
channel key load instead hands the staging and ``LOAD_CTR`` to the channel unit in the cycle in which
it is accepted. ``LOAD_CTR`` is the first counter a transmit slot uses, or the replay floor of a
receive slot.

For example, to load a transmit key into slot 1 with a starting counter of 5 while slot 0 is active,
write ``KEY0`` to ``KEY7``, then 5 to ``LOAD_CTR_LO`` and 0 to ``LOAD_CTR_HI``, then 0x00000204 to
``CMD``, and wait for ``CMD_BUSY`` and ``TX_KEY_BUSY`` to clear and ``TX_SLOT_READY`` bit 1 to set.

A load runs in two steps in the datapath. The key expansion and the hash key H = E(K, 0) take about 70
``clk`` cycles, during which ``TX_KEY_BUSY`` or ``RX_KEY_BUSY`` is set without a break. The powers of H
for the GHASH merge then take about 780 cycles more, and only then does the slot read ready, about 855
cycles (1.7 frames) after the load. In between, the slot reads neither busy nor ready. A load is
complete when its slot reads ready, and a slot never reads ready with the hash key of an earlier key.
These figures were measured by ``make test-sec-real-overlap_idle``.

Each direction makes one table of powers at a time. When both slots of a direction wait, the slot
whose table was not made last goes first, so a slot waits for at most one table of the other slot,
however often that slot is reloaded. A slot therefore reads ready at most 1,650 ``clk`` cycles after
the load pulse of its own last load, whatever the other slot does. ``STATUS`` shows it two or three
``pclk`` cycles later. The bound adds up from the longest case, in which the other slot's table has
just started when this slot's hash key arrives:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - ``clk`` cycles
   * - Key expansion and hash key, with one cycle of wait for a free AES lane in traffic
     - 71
   * - The other slot's table
     - 783
   * - Handover, one cycle more if a hash key arrives in that cycle
     - 2
   * - This slot's table, one cycle to start and 46 multiplications of 17 cycles
     - 783
   * - Total
     - 1,639

``make test-sec-real-table_order`` reloads slot 0 of both directions as soon as the busy bit allows
while slot 1 waits, and then puts a reload of slot 1 behind a whole table of slot 0. It measured 926
and 1,637 cycles in both directions.

A further load of the same direction during the busy time is refused (see Commands). Once the busy bit
has cleared, further loads are accepted while the slot is still not ready:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Further load
     - Result
   * - The same slot
     - The earlier key and its hash key are dropped. The slot ends with the later key and its
       counter or floor, and reads ready as after a single load of the later key
   * - The other slot of the same direction
     - Both loads complete. Each slot ends with its own key, hash key and counter or floor. When the
       earlier table is still being made, the later one follows it, about 780 cycles later
   * - The active transmit slot
     - Refused once the slot is ready. While it is still loading, it is taken as a load of the same
       slot
   * - The transmit slot just switched away from
     - Refused while ``TX_SLOT_DRAIN`` is set

A ``TX_SLOT`` change to a slot that is still loading takes effect at the first header sent after the slot
reads ready, and a receive load of the standby slot in traffic costs no SMF. After the far end has
switched away from a receive slot, software should reload that slot only once the verdict of the last
SMF under it has come (frame 1 of the next SMF), because a load of a slot gives the no-key verdict to an
SMF under it that is still waiting for its tag.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``LANE_ALIGN``
     - All 20 lanes locked and deskewed
   * - 1
     - ``OOF``
     - Out of frame
   * - 2
     - ``LOF``
     - Loss of frame
   * - 3
     - ``OOM``
     - Out of multiframe
   * - 4
     - ``LOM``
     - Loss of multiframe
   * - 5
     - ``AIS``
     - Incoming ODU-AIS (PM STAT 111 in three consecutive frames)
   * - 6
     - ``LCK``
     - Incoming ODU-LCK (PM STAT 101 in three consecutive frames)
   * - 7
     - ``OCI``
     - Incoming ODU-OCI (PM STAT 110 in three consecutive frames)
   * - 8
     - ``SM_BDI``
     - Far-end SM BDI, set and cleared after five consecutive frames
   * - 9
     - ``PM_BDI``
     - Far-end PM BDI, set and cleared after five consecutive frames
   * - 10
     - ``TX_SLOT_ACTIVE``
     - Active transmit slot
   * - 11
     - ``RX_SLOT_ACTIVE``
     - Slot of the SMF being decrypted
   * - 13:12
     - ``TX_SLOT_READY``
     - One bit per transmit slot, key expanded and hash key ready
   * - 15:14
     - ``RX_SLOT_READY``
     - One bit per receive slot
   * - 17:16
     - ``RX_STATE``
     - Receive association state: 0 Hunt, 1 Sync, 2 Loss (3 is never read)
   * - 18
     - ``TX_KEY_BUSY``
     - Transmit key expansion running
   * - 19
     - ``RX_KEY_BUSY``
     - Receive key expansion running
   * - 20
     - ``CMD_BUSY``
     - A command is in flight
   * - 21
     - ``CFG_BUSY``
     - A configuration handoff is in flight or pending
   * - 22
     - ``DP_READY``
     - The datapath is out of reset and reachable
   * - 23
     - ``TX_SLOT_DRAIN``
     - The transmit slot that is not ``TX_SLOT_ACTIVE`` still carries an SMF or its tag (see `Commands`_)
   * - 31:24
     - ``KEY_STAGED``
     - Bit ``k`` set when ``KEYk`` was written since the staging was last cleared

Bits 19:0, bit 23 and ``LANE_LOCK`` come from the datapath through two-flop synchronizers, so they lag
the datapath by two or three ``pclk`` cycles. They read zero while ``DP_READY`` is clear.
``RX_STATE`` crosses as a whole and takes a new value only when two successive samples agree, so it
lags by three or four cycles and reads only states that the association machine was in. For example,
a change from Sync to Loss reads 1 and then 2, never 3 or 0 in between.

ALARM and the interrupt
~~~~~~~~~~~~~~~~~~~~~~~

Every alarm bit is sticky and is cleared by writing 1 to it. A bit that is set again in the cycle of
its clear stays set. A defect bit is set in every ``pclk`` cycle in which its defect shows in
``STATUS`` while ``DP_READY`` is set, so it cannot be cleared while the defect lasts. An event bit is
set by each datapath event, which crosses through a handshake with a pending flag, so two events a
cycle apart set the bit even when the first was just cleared. ``irq`` is registered and is high, one
``pclk`` cycle later, while any bit of ``ALARM & IRQ_EN`` is set.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Field
     - Set by
   * - 0
     - ``LANE_ALIGN_LOSS``
     - ``LANE_ALIGN`` clear
   * - 1
     - ``OOF``
     - ``OOF``
   * - 2
     - ``LOF``
     - ``LOF``
   * - 3
     - ``OOM``
     - ``OOM``
   * - 4
     - ``LOM``
     - ``LOM``
   * - 5
     - ``AIS``
     - ``AIS``
   * - 6
     - ``LCK``
     - ``LCK``
   * - 7
     - ``OCI``
     - ``OCI``
   * - 8
     - ``SM_BDI``
     - ``SM_BDI``
   * - 9
     - ``PM_BDI``
     - ``PM_BDI``
   * - 10
     - ``SKEW_ERR``
     - Lane skew beyond the deskew limit
   * - 11
     - ``LANE_SLIP``
     - A lane relocked at a new position
   * - 12
     - ``FAS_ERR``
     - Errored FAS
   * - 13
     - ``SOF_ERR``
     - Client ``sof`` out of place
   * - 14
     - ``MFAS_ERR``
     - Client MFAS out of sequence
   * - 15
     - ``VERD_MISMATCH``
     - Verdict tag mismatch
   * - 16
     - ``VERD_REPLAY``
     - Verdict replay
   * - 17
     - ``VERD_NOKEY``
     - Verdict no key
   * - 18
     - ``VERD_LOST``
     - Verdict lost
   * - 19
     - ``TX_BREAK``
     - Transmit SMF broken, set by every break that ``CNT_TX_BREAK`` counts
   * - 20
     - ``LRX_ECC_SINGLE``
     - Corrected error in a deskew buffer
   * - 21
     - ``LRX_ECC_DOUBLE``
     - Uncorrectable error in a deskew buffer
   * - 22
     - ``FDEC_ECC_SINGLE``
     - Corrected error in the decoder row buffer
   * - 23
     - ``FDEC_ECC_DOUBLE``
     - Uncorrectable error in the decoder row buffer
   * - 24
     - ``STX_ECC_SINGLE``
     - Corrected error in the transmit security delay buffer
   * - 25
     - ``STX_ECC_DOUBLE``
     - Uncorrectable error in the transmit security delay buffer
   * - 26
     - ``SRX_ECC_SINGLE``
     - Corrected error in the receive security delay buffer
   * - 27
     - ``SRX_ECC_DOUBLE``
     - Uncorrectable error in the receive security delay buffer
   * - 28
     - ``TCM``
     - Any bit of ``TCM_ALARM1`` to ``TCM_ALARM6`` or ``TTI_ALARM`` (read-only summary)

Counters and the snapshot bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counter is 32 bits wide, lives in the datapath and saturates at 0xFFFFFFFF. Single-event inputs
count one per event, and the others add the value their unit reports in each cycle. Software never
reads a live counter. A snapshot command copies all counters, the PRBS counters and the four 64-bit
values into the bank in one ``clk`` cycle, so every figure in the bank belongs to the same instant. The
bank holds its contents until the next snapshot. Read it once ``CMD_BUSY`` is clear. The channel
counters are the exception. They are copied in ``pclk`` when the command is accepted, as
`Channel registers`_ describes.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Name
     - Counts
   * - 0x100
     - ``CNT_FEC_CORR``
     - Corrected FEC symbols
   * - 0x104
     - ``CNT_FEC_UNCORR``
     - Uncorrectable FEC codewords
   * - 0x108
     - ``CNT_SM_BIP``
     - SM BIP-8 violations (bits)
   * - 0x10C
     - ``CNT_SM_BEI``
     - Far-end SM BEI
   * - 0x110
     - ``CNT_PM_BIP``
     - PM BIP-8 violations (bits)
   * - 0x114
     - ``CNT_PM_BEI``
     - Far-end PM BEI
   * - 0x118
     - ``CNT_VERD_PASS``
     - Passing verdicts
   * - 0x11C
     - ``CNT_VERD_MISMATCH``
     - Tag mismatches
   * - 0x120
     - ``CNT_VERD_REPLAY``
     - Replay verdicts
   * - 0x124
     - ``CNT_VERD_NOKEY``
     - No-key verdicts
   * - 0x128
     - ``CNT_VERD_LOST``
     - Lost SMFs
   * - 0x12C
     - ``CNT_TX_SMF``
     - SMFs whose encryption started (one that later breaks still counts)
   * - 0x130
     - ``CNT_TX_BREAK``
     - Transmit SMF breaks, including a break after word 401 of frame 15 that leaves its SMF complete
   * - 0x134
     - ``CNT_SOF_ERR``
     - Client ``sof`` errors
   * - 0x138
     - ``CNT_MFAS_ERR``
     - Client MFAS errors
   * - 0x13C
     - ``CNT_FAS_ERR``
     - Errored FAS
   * - 0x140
     - ``CNT_SKEW_ERR``
     - Skew errors
   * - 0x144
     - ``CNT_LANE_SLIP``
     - Lane slips
   * - 0x148
     - ``CNT_LRX_ECC_CORR``
     - Corrected deskew buffer words
   * - 0x14C
     - ``CNT_LRX_ECC_UNCORR``
     - Uncorrectable deskew buffer words
   * - 0x150
     - ``CNT_FDEC_ECC_CORR``
     - Corrected decoder row buffer words
   * - 0x154
     - ``CNT_FDEC_ECC_UNCORR``
     - Uncorrectable decoder row buffer words
   * - 0x158
     - ``CNT_STX_ECC_CORR``
     - Corrected transmit security delay buffer words
   * - 0x15C
     - ``CNT_STX_ECC_UNCORR``
     - Uncorrectable transmit security delay buffer words
   * - 0x160
     - ``CNT_SRX_ECC_CORR``
     - Corrected receive security delay buffer words
   * - 0x164
     - ``CNT_SRX_ECC_UNCORR``
     - Uncorrectable receive security delay buffer words
   * - 0x1E0, 0x1E4
     - ``TX_CTR0_LO``, ``TX_CTR0_HI``
     - Next counter of transmit slot 0
   * - 0x1E8, 0x1EC
     - ``TX_CTR1_LO``, ``TX_CTR1_HI``
     - Next counter of transmit slot 1
   * - 0x1F0, 0x1F4
     - ``RX_FLOOR0_LO``, ``RX_FLOOR0_HI``
     - Replay floor of receive slot 0
   * - 0x1F8, 0x1FC
     - ``RX_FLOOR1_LO``, ``RX_FLOOR1_HI``
     - Replay floor of receive slot 1

With ``SNAPSHOT_CLEAR`` the count in the bank plus the count at the next snapshot always equals what a
single running counter would have shown, so nothing is lost across a clear. For example, with one event
in every cycle and a clear at cycle 100, the bank reads 100 and a snapshot at cycle 150 reads 50.

TCM and trail trace
~~~~~~~~~~~~~~~~~~~

The TCM levels and the trail trace tables have their own registers at 0x200 and up, and their
counters at 0x300 and up in the snapshot bank. ``TCM_CTRL1`` to ``PM_TTI_CTRL`` belong to the
configuration set. The status registers come from the datapath through two-flop synchronizers, lag it
by two or three ``pclk`` cycles and read zero while ``DP_READY`` is clear, as the datapath fields of
``STATUS`` do. The rules are in the specification's sections on tandem connection monitoring and
trail trace.

.. list-table:: ``TCM_CTRLk``
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``TX_MODE``
     - 0
     - 0 transparent, 1 source
   * - 2:1
     - ``RX_MODE``
     - 0
     - 0 transparent, 1 monitor, 2 sink, 3 reserved (acts as transparent)
   * - 5:4
     - ``DM_MODE``
     - 0
     - 0 pass, 1 loopback, 2 originate, 3 reserved (acts as pass)
   * - 8
     - ``AIS_EN``
     - 0
     - Sink only: ODU-AIS to the client during trail signal fail
   * - 9
     - ``BDI_EN``
     - 0
     - Sink only: BDI from the level's transmit source during trail signal fail
   * - 10
     - ``TIM_ACT``
     - 0
     - The level's TIM counts toward its trail signal fail
   * - 13:12
     - ``TIM_MODE``
     - 0
     - 0 off, 1 SAPI, 2 DAPI, 3 SAPI and DAPI

``SM_TTI_CTRL`` and ``PM_TTI_CTRL`` hold ``TIM_ACT`` (bit 10) and ``TIM_MODE`` (13:12) of the SM and
PM layers, with the same codes. SM ``TIM_ACT`` sends ODU-AIS to the client and SM BDI to the far end
during SM TIM, and PM ``TIM_ACT`` sends ODU-AIS to the client during PM TIM.

Trail trace window
^^^^^^^^^^^^^^^^^^

.. list-table:: ``TTI_ADDR``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - ``BYTE``
     - Byte of the trace, 0 to 63 (0 to 31 in the expected table)
   * - 10:8
     - ``LAYER``
     - 0 SM, 1 PM, 2 to 7 TCM1 to TCM6
   * - 13:12
     - ``TABLE``
     - 0 transmit, 1 expected, 2 accepted (3 is refused)

.. list-table:: ``TTI_RDATA``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``DATA``
     - The byte read, 00 when ``UNCORR`` is set or the accepted trace is not valid
   * - 8
     - ``VALID``
     - The valid bit of the table and layer read
   * - 9
     - ``UNCORR``
     - The word read was uncorrectable. A word not written since the datapath reset is read
       unchecked and never sets it

Only ``TTI_READ`` changes ``TTI_RDATA``. The command keeps ``CMD_BUSY`` set until the result is in
``TTI_RDATA``, so the first read of ``TTI_RDATA`` after ``CMD_BUSY`` has cleared returns it. While
``CMD_BUSY`` is set, ``TTI_RDATA`` can be read and holds the previous result. ``TTI_WRITE``,
``TTI_VALIDATE`` and ``TTI_INVALIDATE`` keep ``CMD_BUSY`` set until they have been carried out, so a
command written after ``CMD_BUSY`` clears sees their effect. A window access waits in the datapath
for at most a few cycles behind the transmit fetches and received bytes of the trail trace unit, so
its time is set by the command crossing, as for any other command.

.. list-table:: ``TTI_STATUS``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``TX_VALID``
     - Bit ``n`` set when the transmit table of layer ``n`` is valid (bit 1, PM, reads 0)
   * - 15:8
     - ``EXP_VALID``
     - Bit ``8 + n`` set when the expected table of layer ``n`` is valid
   * - 23:16
     - ``RX_VALID``
     - Bit ``16 + n`` set once layer ``n`` has an accepted trace
   * - 31:24
     - ``TIM``
     - Bit ``24 + n`` set while layer ``n`` declares TIM

``TTI_STATUS.TIM`` and ``TTI_ALARM.TIM`` show the trail trace unit's result for every layer, whatever
the level's ``RX_MODE``, while ``TCM_STATUSk.TIM`` shows it only for a level in monitor or sink mode.
After a datapath reset ``TX_VALID`` and ``EXP_VALID`` read zero, which is the request to reload the
tables. For example, to send an SM trace, write each byte ``b`` (0 to 63) with ``TTI_ADDR`` = ``b``,
``TTI_WDATA`` = the byte and ``CMD`` = 0x00000010, waiting for ``CMD_BUSY`` to clear each time, and
then validate it with ``TTI_ADDR`` = 0 and ``CMD`` = 0x00000040. To read byte 20 of the accepted
TCM2 trace, write ``TTI_ADDR`` = 0x00002314 and ``CMD`` = 0x00000020, wait for ``CMD_BUSY`` to clear
and read ``TTI_RDATA``.

Loading the tables after power-up or after a datapath reset never sets ``TTI_ALARM`` bits 8 and 9 or
moves ``CNT_TTI_ECC_CORR`` and ``CNT_TTI_ECC_UNCORR``, whatever the RAM held, and each command keeps
``CMD_BUSY`` set no longer than at any other time. This is because a word is read unchecked until it
has been written since the datapath reset, the read half of a ``TTI_WRITE`` included, as the
specification's table ECC rules give. An error injected with ``INJECT`` is stored by a write, so it
is counted like any other.

Level status and delay measurement
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table:: ``TCM_STATUSk``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``LTC``
     - Accepted STAT 000
   * - 1
     - ``AIS``
     - Accepted STAT 111
   * - 2
     - ``LCK``
     - Accepted STAT 101
   * - 3
     - ``OCI``
     - Accepted STAT 110
   * - 4
     - ``IAE``
     - Accepted STAT 010
   * - 5
     - ``BIAE``
     - Far-end BIAE, BEI/BIAE 1011 in three consecutive frames
   * - 6
     - ``BDI``
     - Far-end BDI, set and cleared after five consecutive frames
   * - 7
     - ``TIM``
     - Trail trace mismatch of the level (whatever ``TIM_ACT``)
   * - 8
     - ``TSF``
     - Trail signal fail
   * - 9
     - ``DM_RUNNING``
     - A delay measurement runs
   * - 10
     - ``DM_DONE``
     - The last measurement gave a result, in ``DM_RESULTk``
   * - 11
     - ``DM_FAILED``
     - The last measurement failed

Bits 8:0 read zero while the level's ``RX_MODE`` is transparent. ``DM_RESULTk`` reads the result in
bits 15:0 while ``DM_DONE`` reads set, and zero otherwise. The datapath sets the result and
``DM_DONE`` in the same ``clk`` cycle and holds the result until the next start. ``DM_RUNNING``,
``DM_DONE``, ``DM_FAILED`` and the result of a level cross together and take a new value only when
two successive samples agree, so they lag the datapath by three or four ``pclk`` cycles, one more
than the other bits. A read therefore never shows two of the three bits set or a mix of two results.
A measurement that fails within two ``pclk`` cycles of its start can read with none of them set for
a cycle. The datapath sets
``DM_RUNNING`` in the cycle in which it takes a start, so from the first access that reads
``CMD_BUSY`` clear after an accepted ``DM_START``, ``TCM_STATUSk`` shows that measurement running or
ended. A start is refused with ``pslverr`` as `Commands`_ lists. For example, to measure on TCM1,
write 0x00000020 (originate) to ``TCM_CTRL1``, wait for ``CFG_BUSY`` to clear, write 0x00001400 to
``CMD``, poll ``TCM_STATUS1`` until ``DM_DONE`` or ``DM_FAILED`` sets and read ``DM_RESULT1``.

Alarms and counters
^^^^^^^^^^^^^^^^^^^

``TCM_ALARMk`` and ``TTI_ALARM`` follow the rules of ``ALARM``: sticky, cleared by writing 1, a
defect bit set in every ``pclk`` cycle in which its defect shows while ``DP_READY`` is set, an event
bit set by each event. ``ALARM`` bit 28 is the OR of every bit of ``TCM_ALARM1`` to ``TCM_ALARM6`` and
``TTI_ALARM``. It cannot be cleared on its own and clears when they are all clear. ``irq`` is high
while any bit of ``ALARM & IRQ_EN``, of ``TCM_ALARMk & TCM_IRQ_EN`` for any ``k`` or of
``TTI_ALARM & TTI_IRQ_EN`` is set, so with ``IRQ_EN`` bit 28 set every TCM alarm raises ``irq``
whatever its own enable.

.. list-table:: ``TCM_ALARMk``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Set by
   * - 8:0
     - ``LTC`` to ``TSF``
     - The ``TCM_STATUSk`` bit of the same position
   * - 10
     - ``DM_DONE``
     - A measurement gave a result
   * - 11
     - ``DM_FAILED``
     - A measurement failed

.. list-table:: ``TTI_ALARM``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Set by
   * - 7:0
     - ``TIM``
     - Bit ``n`` while layer ``n`` declares TIM
   * - 8
     - ``ECC_SINGLE``
     - A corrected read of a trail trace table word
   * - 9
     - ``ECC_DOUBLE``
     - An uncorrectable read of a trail trace table word

The counters below sit in the snapshot bank with the others and follow its rules: 32 bits,
saturating, copied by ``SNAPSHOT`` and cleared by ``SNAPSHOT_CLEAR`` in the same ``clk`` cycle.

.. list-table:: TCM counters
   :header-rows: 1
   :widths: 22 24 54

   * - Offset
     - Name
     - Counts
   * - 0x300 + 8(k-1)
     - ``CNT_TCMk_BIP``
     - Near-end BIP-8 violations (bits) of level ``k``, monitor or sink
   * - 0x304 + 8(k-1)
     - ``CNT_TCMk_BEI``
     - Far-end BEI of level ``k``, monitor or sink
   * - 0x330
     - ``CNT_TTI_ECC_CORR``
     - Reads of a trail trace table word with a corrected error
   * - 0x334
     - ``CNT_TTI_ECC_UNCORR``
     - Reads of an uncorrectable trail trace table word

Channel registers
~~~~~~~~~~~~~~~~~

The channel registers at 0x400 to 0x4FC are served in ``pclk`` by the channel unit, with the same zero
wait states and access rules as the rest of the map. None of them depends on ``DP_READY`` or
``CMD_BUSY``. Offsets 0x448 to 0x47C and 0x4C0 to 0x4FC are unmapped. The behaviour behind these
registers is given in the specification's section on the key-exchange channel.

.. list-table:: ``KEX_CTRL``
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``TX_EN``
     - 0
     - The channel replaces the client's GCC1 and GCC2 bytes on transmit
   * - 1
     - ``RX_EN``
     - 0
     - The channel takes the received GCC1 and GCC2 bytes, and the client gets zeros there

.. list-table:: ``KEX_CMD``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``RELEASE``
     - Free the read slot
   * - 1
     - ``ZEROIZE``
     - Zeroize the channel, as ``CMD`` ``ZEROIZE`` does for it. Never refused, and with bit 0 also set
       it acts alone

.. list-table:: ``KEX_SEND``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``LEN``
     - Message length in bytes, 1 to 256
   * - 23:16
     - ``TYPE``
     - Message type, sent in the first header byte

.. list-table:: ``KEX_STATUS``
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``FILL``
     - A transmit slot is the fill slot
   * - 2:1
     - ``FILL_SLOT``
     - Number of the fill slot (0 while ``FILL`` is clear)
   * - 6:4
     - ``TX_QUEUED``
     - Number of transmit slots in ``QUEUED``, ``READY`` or ``WIRE``, 0 to 4
   * - 8
     - ``RX_READY``
     - A receive slot is the read slot
   * - 11:9
     - ``RX_COUNT``
     - Number of receive slots in ``READY`` or ``READ``, 0 to 4
   * - 12
     - ``RX_DAMAGED``
     - A ``KEX_RX_DATA`` read of the read slot met an uncorrectable word since the slot became the
       read slot
   * - 13
     - ``TX_KEY_VALID``
     - A transmit channel key and its hash key are installed
   * - 14
     - ``RX_KEY_VALID``
     - A receive channel key and its hash key are installed
   * - 15
     - ``TX_KEY_BUSY``
     - The hash key of a transmit channel load is being computed
   * - 16
     - ``RX_KEY_BUSY``
     - A receive channel load is waiting or its hash key is being computed
   * - 17
     - ``ZEROIZE_BUSY``
     - A channel zeroize is running
   * - 18
     - ``ENGINE_BUSY``
     - The channel engine runs a job or has one queued
   * - 19
     - ``TX_ON_WIRE``
     - A transmit slot is in ``WIRE``
   * - 20
     - ``LINE_READY``
     - The datapath side of the channel is out of reset and its crossing is up

Every field is live in ``pclk`` with no lag, except ``LINE_READY``, which follows the crossing. A new
fill slot is taken in the cycle after the old one was sent, or after a slot became free while there
was none, so the first access after reset reads ``FILL`` set with slot 0 (and ``KEX_SLOTS`` reads
0x00000001).

.. list-table:: ``KEX_RX_INFO``
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - 8:0
     - ``LEN``
     - Length of the message in the read slot, 1 to 256
   * - 23:16
     - ``TYPE``
     - Type of that message
   * - 31
     - ``VALID``
     - There is a read slot

``KEX_RX_INFO``, ``KEX_RX_SEQ_LO`` and ``KEX_RX_SEQ_HI`` read zero while there is no read slot.
``KEX_TX_SEQ`` changes only on an accepted send, a transmit channel load, a zeroize and a management
reset, all under software's control, so its halves can be read one after the other. The floor moves
whenever a message passes its tag, so a consistent 64-bit floor is read as ``HI``, ``LO``, ``HI`` and
taken when both ``HI`` reads agree.

``KEX_SLOTS`` holds transmit slot ``i`` (0 to 3) in bits 4i+2:4i and receive slot ``i`` in bits
16+4i+2:16+4i. The other bits read zero.

.. list-table:: Channel slot states
   :header-rows: 1
   :widths: 10 20 20 50

   * - Code
     - Transmit
     - Receive
     - Meaning
   * - 0
     - ``FREE``
     - ``FREE``
     - Holds no message
   * - 1
     - ``FILL``
     - ``STORE``
     - Written by software through ``KEX_TX_DATA``, or by the deframer as a frame arrives
   * - 2
     - ``QUEUED``
     - ``QUEUED``
     - Its engine job is queued or running
   * - 3
     - ``READY``
     - ``READY``
     - Job done, waiting for the framer, or for software to read it
   * - 4
     - ``WIRE``
     - ``READ``
     - Being sent by the framer, or the read slot of ``KEX_RX_DATA``

Codes 5 to 7 are never read.

A channel access is refused with ``pslverr`` and has no effect in these cases, besides the general
ones of `Access rules`_:

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Access
     - Refused when
     - Counted
   * - ``KEX_TX_DATA`` write
     - There is no fill slot, the fill slot already holds 64 words, or ``pstrb`` is not 0xF
     - ``REFUSED``
   * - ``KEX_SEND`` write
     - There is no fill slot, ``LEN`` is 0 or above 256, ``LEN`` is above four times the words written
       to the fill slot, ``TX_KEY_VALID`` is clear, ``TX_KEY_BUSY`` or ``ZEROIZE_BUSY`` is set, or
       ``KEX_TX_SEQ`` is 0xFFFFFFFF_FFFFFFFF
     - ``REFUSED``
   * - ``KEX_RX_DATA`` read
     - There is no read slot (the read returns zero)
     - no
   * - ``KEX_CMD`` write
     - Neither bit is set, or ``RELEASE`` alone while there is no read slot
     - no

``REFUSED`` counts the refused writes to ``KEX_TX_DATA`` and ``KEX_SEND`` and sets
``KEX_ALARM.REFUSED``. Other refused accesses in the window are not counted.

.. list-table:: ``KEX_ALARM``
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Field
     - Set by
   * - 0
     - ``RX_MSG``
     - A receive slot became ``READY``
   * - 1
     - ``TX_FREED``
     - A transmit slot left ``QUEUED``, ``READY`` or ``WIRE`` for ``FREE``
   * - 2
     - ``DROP_FCS``
     - Each count of ``KEX_CNT_DROP_FCS``
   * - 3
     - ``DROP_LEN``
     - Each count of ``KEX_CNT_DROP_LEN``
   * - 4
     - ``DROP_REPLAY``
     - Each count of ``KEX_CNT_DROP_REPLAY``
   * - 5
     - ``DROP_TAG``
     - Each count of ``KEX_CNT_DROP_TAG``
   * - 6
     - ``DROP_OVERRUN``
     - Each count of ``KEX_CNT_DROP_OVERRUN``
   * - 7
     - ``DROP_ABORT``
     - Each count of ``KEX_CNT_DROP_ABORT``
   * - 8
     - ``DROP_ECC``
     - Each count of ``KEX_CNT_RX_DROP_ECC`` or ``KEX_CNT_TX_DROP_ECC``
   * - 9
     - ``DROP_KEY``
     - Each count of ``KEX_CNT_RX_DROP_KEY``
   * - 10
     - ``UNDERRUN``
     - Each count of ``KEX_CNT_UNDERRUN``
   * - 11
     - ``ECC_SINGLE``
     - Each count of ``KEX_CNT_ECC_CORR``
   * - 12
     - ``ECC_DOUBLE``
     - Each count of ``KEX_CNT_ECC_UNCORR``
   * - 13
     - ``REFUSED``
     - Each count of ``KEX_CNT_REFUSED``
   * - 14
     - ``TX_LOST``
     - Each count of ``KEX_CNT_TX_LOST``

``KEX_ALARM`` bits are events, set in the ``pclk`` cycle of the event and cleared by writing 1. A bit
set again in the cycle of its clear stays set. ``KEX_IRQ_EN`` holds bits 14:0. ``irq`` is also high
while any bit of ``KEX_ALARM & KEX_IRQ_EN`` is set, one ``pclk`` cycle after it is.

The channel counters live in ``pclk``. Each is 32 bits wide and saturates at 0xFFFFFFFF. They are
copied into their part of the snapshot bank in the ``pclk`` cycle in which ``CMD`` ``SNAPSHOT`` or
``SNAPSHOT_CLEAR`` is accepted, which is a few cycles before the datapath counters are copied in
``clk``. ``SNAPSHOT_CLEAR`` restarts them from zero in that cycle, and the increment of that cycle lands
in the new count. Their bank is read at any time, since it is already complete when the command is
accepted.

.. list-table:: Channel counters
   :header-rows: 1
   :widths: 10 28 62

   * - Offset
     - Name
     - Counts
   * - 0x480
     - ``KEX_CNT_TX_SENT``
     - Messages whose closing flag was taken by the crossing
   * - 0x484
     - ``KEX_CNT_RX_ACCEPTED``
     - Received messages that became ``READY``
   * - 0x488
     - ``KEX_CNT_DROP_FCS``
     - Frames with a bad FCS
   * - 0x48C
     - ``KEX_CNT_DROP_LEN``
     - Frames too short, with a bad length field, or longer or shorter than their length field
   * - 0x490
     - ``KEX_CNT_DROP_REPLAY``
     - Messages dropped by the replay filter at the closing flag or by the floor step at tag pass
   * - 0x494
     - ``KEX_CNT_DROP_TAG``
     - Messages whose tag failed
   * - 0x498
     - ``KEX_CNT_DROP_OVERRUN``
     - Frames that started with no free receive slot
   * - 0x49C
     - ``KEX_CNT_DROP_ABORT``
     - Frames ended by an abort, a gap or ``RX_EN`` cleared
   * - 0x4A0
     - ``KEX_CNT_RX_DROP_ECC``
     - Receive jobs that read an uncorrectable word
   * - 0x4A4
     - ``KEX_CNT_RX_DROP_KEY``
     - Receive messages and frames dropped by a receive channel load or a zeroize, frames started
       during a zeroize, and frames closed with no receive key
   * - 0x4A8
     - ``KEX_CNT_TX_DROP_ECC``
     - Transmit messages dropped because their job or the framer read an uncorrectable word
   * - 0x4AC
     - ``KEX_CNT_TX_LOST``
     - Transmit messages lost to ``TX_EN`` cleared, the crossing going down or a zeroize
   * - 0x4B0
     - ``KEX_CNT_UNDERRUN``
     - Frames in which the datapath side found its channel buffer empty
   * - 0x4B4
     - ``KEX_CNT_ECC_CORR``
     - Slot RAM reads with a corrected error, by any reader
   * - 0x4B8
     - ``KEX_CNT_ECC_UNCORR``
     - Slot RAM reads with an uncorrectable error, by any reader
   * - 0x4BC
     - ``KEX_CNT_REFUSED``
     - Refused ``KEX_TX_DATA`` writes and ``KEX_SEND`` writes

Resets
~~~~~~

Each reset must be held for at least four cycles of the other domain's clock. The table gives what a
reset of one domain alone does.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Datapath reset (``rst_n``) alone
     - Management reset (``presetn``) alone
   * - Configuration registers
     - Kept. They are handed to the datapath again as soon as ``DP_READY`` sets, and until that
       handoff lands the datapath is held as in reset
     - Return to their reset values. The datapath keeps running on the values it has, and the first
       configuration write after the reset hands over the whole set
   * - Key staging, ``LOAD_CTR``
     - Kept
     - Cleared
   * - Key slots, counters, snapshot bank
     - Cleared
     - Kept
   * - ``STATUS`` datapath fields, ``LANE_LOCK``
     - Read zero while ``DP_READY`` is clear
     - Read zero until ``DP_READY`` sets, then track the datapath
   * - ``ALARM``, ``IRQ_EN``, ``irq``
     - Kept. No defect bit is set while ``DP_READY`` is clear
     - Cleared, so ``irq`` goes low
   * - Command in flight
     - Aborted. It took effect before the reset or not at all, and ``CMD_BUSY`` clears. A key load
       that was aborted has already cleared the staging
     - Carried out exactly as written or not at all. A command accepted as the reset asserts, or
       on the last ``pclk`` edge before it, is dropped. ``CMD_BUSY`` reads 1 until the datapath has dropped its
       acknowledge
   * - Configuration handoff in flight
     - Aborted and repeated once ``DP_READY`` sets
     - Dropped. The datapath keeps a complete old or complete new set, never a mix
   * - Event in flight to ``ALARM``
     - Lost
     - May still set its alarm bit in the first cycles after the reset
   * - TCM and trail trace registers
     - Kept. Tables, valid bits and level state in the datapath are cleared as the specification's
       reset table for levels and tables gives
     - ``TCM_CTRLk``, ``SM_TTI_CTRL``, ``PM_TTI_CTRL``, ``TTI_ADDR``, ``TTI_WDATA``, ``TTI_RDATA``,
       the TCM and trail trace alarms and enables return to zero. The tables, valid bits and levels
       are kept
   * - Key-exchange channel
     - Registers, keys, sequence numbers, floor, slots and counters kept. The frame on the line in each
       direction is lost, as the specification's section on the channel gives
     - Everything cleared, keys included. The datapath side sends flags until the crossing is back

The block takes each reset release on the second edge of that domain's clock. Each side sees the
other side's reset only through a synchronizer in its own clock, so ``DP_READY`` clears on the second
or third ``pclk`` edge after ``rst_n`` asserts. The datapath clears the snapshot bank only once it
has seen ``DP_READY`` clear, on the fourth ``clk`` edge after it takes the release of ``rst_n``, and
``DP_READY`` sets on the second or third ``pclk`` edge after that, or on the second ``pclk`` edge
after the block takes the release of ``presetn`` if that is later. A command accepted in the cycles
before ``DP_READY`` clears is aborted with the reset, and a counter read there returns the bank as it
stood before the reset. Counting ``pclk`` edges from the release of ``presetn``, an access that completes on
edge 1 or 2 gets ``pslverr``, an access that completes on edge 3 or 4 sees the reset values but has
its commands and counter reads refused, and from edge 5 on everything is accepted. On edges 3 and 4
``CMD_BUSY`` and ``CFG_BUSY`` read 1, because the block waits there to see both acknowledges of the
crossing low and the datapath side of each handshake idle, which it cannot tell apart from a command
or handoff still in flight. After a datapath
reset alone the registers keep their values, and commands and counter reads are refused until
``DP_READY`` sets, which is three or four ``pclk`` edges after the release of ``rst_n`` with ``pclk``
at 100 MHz. The datapath outputs of the block
(configuration, key load, zeroize and error insertion) hold their reset values while ``rst_n`` is
asserted, and the configuration keeps its reset values until the first handoff lands. The datapath
is held meanwhile, as the specification's Resets section describes.
