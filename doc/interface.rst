Kildare-OTNE interface specification
====================================

Kildare-OTNE carries one OTU4 in each direction between an ODU4 client and a 20-lane OTL4.4 line.
On transmit it encrypts and authenticates the ODU4 payload with AES-256-GCM, adds the OTU4 section
overhead and RS(255,239) FEC, scrambles the frame and distributes it over the lanes. On receive it
aligns and deskews the lanes, finds the frame, corrects it, checks the overhead, decrypts the payload
on the fly and gives a verdict on every security multiframe one multiframe later. This document is what
verification works from: everything seen at the ports and registers is defined here or in the register
map (see `Registers`_). G.709 (Interfaces for the optical transport network) is cited for the frame
structure, the overhead fields, the FEC and the scrambler, and G.798 (Characteristics of optical
transport network hierarchy equipment functional blocks) for the defect timing.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Datapath clock, 425 MHz
   * - ``rst_n``
     - in
     - 1
     - Datapath reset, active low, asserted asynchronously, released inside the block on the second
       ``clk`` edge
   * - ``pclk``
     - in
     - 1
     - Management clock, 100 MHz
   * - ``presetn``
     - in
     - 1
     - Management reset, active low, same release rule in ``pclk``
   * - ``line_rx_valid``
     - in
     - 1
     - One lane word on every lane of ``line_rx_data``
   * - ``line_rx_data``
     - in
     - 320
     - Lane ``p`` in bits [16p+15:16p], bit 15 received first
   * - ``line_tx_valid``, ``line_tx_data``
     - out
     - 1, 320
     - Same layout on transmit
   * - ``client_tx_valid``, ``client_tx_sof``, ``client_tx_data``
     - in
     - 1, 1, 320
     - ODU4 into the block on the frame grid, ``sof`` on word 0 of a frame
   * - ``client_rx_valid``, ``client_rx_sof``, ``client_rx_data``
     - out
     - 1, 1, 320
     - ODU4 out of the block, same grid
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 12-bit address, 32-bit data
     - APB4 request in ``pclk``
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt in ``pclk``, the OR of the enabled sticky alarms

No port has a ready, and the block never stalls either side. Each direction is a fixed-delay pipeline,
so every valid word in gives exactly one valid word out, in order. The delay is fixed when counted in
valid words through the FEC decoder and the lane transposes and in cycles elsewhere. Inputs may be valid
on every cycle or gapped in any pattern. At the OTU4 rate the line carries 408 words in 1.168 us, which
is 349.4 M words/s or 82.2 percent of the cycles at 425 MHz.

Frame grid
----------

Both the client and the line side use the OTU4 frame of 4 rows by 4080 columns. A frame is 408 words
of 40 bytes. Byte 0 of a word is in bits [319:312]. Word ``w`` (0 to 407) covers row ``w / 102 + 1``
and row bytes ``40 (w mod 102)`` to ``40 (w mod 102) + 39``, where row byte ``b`` is column ``b + 1``.
For example word 204 starts row 3, and column 12 of row 3 is byte 11 of word 204.

.. list-table:: Fields used by the block
   :header-rows: 1
   :widths: 22 20 29 29

   * - Row, columns
     - Field
     - Transmit (client to line)
     - Receive (line to client)
   * - 1, 1-6
     - FAS
     - Generated as F6 F6 F6 28 28 28; the line carries the lane marker in column 6
     - Checked; delivered as received, column 6 restored to 28
   * - 1, 7
     - MFAS
     - Taken from the client
     - Multiframe alignment; delivered as received
   * - 1, 8-10
     - SM (TTI, BIP-8, BEI/BIAE/BDI/IAE)
     - Generated; TTI from the SM transmit trace
     - Checked, TTI accepted; zero to the client
   * - 1, 11-14
     - GCC0, OSMC, RES
     - Zero
     - Ignored; zero to the client
   * - 2, 1-2; 3, 13-14; 4, 9-14
     - Security overhead, 10 bytes a frame
     - Generated
     - Extracted; zero to the client
   * - 2, 3
     - PM&TCM (DMt1-DMt6, DMp)
     - DMti per level passed, looped back or originated; DMp passed
     - Read; passed
   * - 2, 5-13; 3, 1-9
     - TCM6 to TCM1 (TTI, BIP-8, BEI/BIAE/BDI/STAT)
     - Per level passed or sourced
     - Per level passed, monitored or terminated (zero to the client)
   * - 3, 10-12
     - PM (TTI, BIP-8, BEI/BDI/STAT)
     - Passed
     - Monitored, TTI accepted; passed
   * - 1-4, 15-16
     - OPU overhead
     - Passed
     - Passed
   * - 1-4, 17-3824
     - OPU payload
     - Encrypted in secure mode
     - Decrypted in secure mode
   * - 1-4, 3825-4080
     - RS parity
     - Generated
     - Used; zero to the client
   * - 4, 1-4
     - GCC1, GCC2
     - Passed, or the key-exchange channel with ``TX_EN``
     - Passed, or taken by the key-exchange channel with ``RX_EN`` (zero to the client)
   * - Other ODU overhead
     - TCM ACT, FTFL, APS, EXP
     - Passed
     - Passed

On the client transmit side the block ignores the client's FAS, row 1 columns 8-14, the security
overhead bytes and the FEC area. It takes the client's MFAS as the line MFAS so that the ODU multiframe
structures keep their phase.

Transmit grid
~~~~~~~~~~~~~

The transmitter keeps a flywheel grid of 408 valid words. After reset the first client ``sof`` aligns
it at once. A later ``sof`` on any other word raises the sof error event and does not cut the frame
short. The grid moves to the new phase only after three consecutive frames with ``sof`` at that same
other phase. A missing ``sof`` raises no event. Once the grid is aligned, a client MFAS that is not the
previous MFAS plus one (mod 256) raises the MFAS error event. Either break ends the security multiframe
in progress (see `Breaks`_). From reset up to the first SMF start the transmitter is in a break as well.

Line lanes
----------

The line follows the G.709 OTL4.4 multilane distribution. Frame ``n`` is cut into 1020 increments of
16 bytes, and increment ``i`` goes to logical lane ``(i + n) mod 20``. An increment takes 8 consecutive
lane words of its lane, first byte in bits 15:8. All lanes send their ``k``-th lane word of a frame in
the same cycle, so lane word ``k`` (0 to 407) of frame ``n`` on logical lane ``L`` carries bytes
``2 (k mod 8)`` and ``2 (k mod 8) + 1`` of increment ``20 (k / 8) + ((L - n) mod 20)``. On transmit,
logical lane ``L`` is physical lane ``L``, and the first frame after reset is frame 0.

The FAS is increment 0, so it appears on logical lane ``n mod 20`` in lane words 0 to 2 as
``F6F6 F628 28LL``, where ``LL`` is the logical lane marker ``n mod 240``. A receiver therefore learns a
lane's identity as ``LLM mod 20`` and the frame number from the same byte. The FEC is computed with OA2
(28) in that byte, the marker is written after encoding and scrambling, and the receiver restores OA2
before framing and decoding. An error-free line therefore decodes with zero corrections.

Lane alignment
~~~~~~~~~~~~~~

Each physical lane is aligned on its own. Any bit offset (0 to 15) and any permutation of logical lanes
onto physical lanes is accepted. A lane locks on the first FAS with a valid marker (below 240) whose
logical lane is not claimed by another locked lane and whose position lies in the skew window of the
lanes already locked. A locked lane checks its FAS every 8160 lane words. At the expected position the
FAS counts as present when its five fixed bytes have at most four wrong bits out of 40 and the marker is
the expected one. A consistent FAS elsewhere relocks the lane there (a slip). After three misses with no
alternative the lane hunts again.

A lock is firm or provisional. A lane that has missed its FAS, or any lane while the group is not
aligned, holds only a provisional lock, which claims no logical lane and does not limit the window. The
lock becomes firm again when the lane finds its FAS at the expected position or relocks on a fresh one.
A fresh FAS replaces an older claim on the same logical lane.

The skew between lanes is the difference of their positions in lane words, and the most delayed lane is
the one whose words arrive last. Up to ``KD_SKEW_MAX`` = 120 lane words of skew is absorbed by the
128-entry deskew buffers. Once all 20 lanes hold firm locks with distinct logical lanes inside the
window, the buffers are read two lane words behind the most delayed lane, and lane alignment is declared
about 128 lane words later. The second word of margin leaves room for that lane to slip back by one
word. Lane alignment ends when a lane hunts again or a relock cannot be absorbed (below). A group whose
skew exceeds 120 is never declared aligned.

While lanes are not aligned the receive chain still produces one word per valid line word, with zero
data and alignment off, so downstream units and the client see ODU-AIS. While they are aligned, a word
leaves with alignment on only when each of its 20 lane words was fed, and any other word leaves with
zero data and alignment off while lane alignment stays declared. A lane word is fed when its lane held
a firm lock as it was written, or a provisional lock in one of these cases:

- the lock became provisional at most 64 lane words before
- the lock is not older than the last cut (below), and the last lane FAS check that counts towards a
  cut found its FAS in place
- the lock is older than the last cut, and since that cut some lock older than it has found its FAS
  in place

So during a cut no provisional lane is fed, and when the lanes come back in place the flywheel carries
them again from the first FAS found in place. The 64 words give a slipped lane time to relock before its
words are held back, because holding back one lane word holds back the whole word.

.. list-table:: Lane faults while aligned
   :header-rows: 1
   :widths: 25 75

   * - Fault
     - Response
   * - One lane word inserted into or removed from one lane, group skew still at most 120
     - The lane relocks at its next FAS, at most 8160 lane words after the slip, and lane alignment
       stays declared unless the second-slip rule below applies. Only that lane's words are wrong,
       from the slip up to its relock, so the frames in between carry wrong bytes on that lane and a
       slip just ahead of the lane's FAS costs least. A removed word also leaves one stale word of
       that lane just after the relock. Every other lane's words pass unchanged, and the lane slip event pulses
       once
   * - A lane relocks more than one word away
     - Absorbed as a slip while the lane stays inside the window of the other firm lanes and is at most
       one lane word more delayed than the most delayed lane was when the group aligned. Otherwise the
       group realigns. A lane that relocks k words earlier skips k places of its buffer, which still hold
       what it wrote there 128 places before. Those words leave aligned or not by the rule above, as of
       the time they were written
   * - Cut
     - Two lane FAS misses in a row, on any lanes and with no lane FAS found at its expected position
       between them, are taken as a cut, which starts at the first of the two. Only a lock taken or
       confirmed since the last cut can count a miss. Every lock older than the cut then becomes
       provisional and every FAS candidate seen so far is dropped, so a lane can join an alignment again
       only on a FAS that reaches it after the cut started. A cut
       can also be seen after its end, when the lanes come back moved and miss their FAS in turn, and
       a gap that takes the same words from every lane is seen that way at the second lane FAS after
       it. A cut after which no two misses come in a row counts as single misses
   * - Skew beyond 120
     - The skew error event is raised on the first lock taken or refused against a firm lane more than
       120 lane words away, and not again until lane alignment is next declared, so every excursion
       beyond the limit counts once
   * - A second slip on one lane with no idle line cycle since that lane's previous slip
     - The lane relocks at its new position, lane alignment ends and the group realigns. The lane slip
       event pulses, and the skew error event pulses under the rule for skew beyond 120. A
       realignment also clears the lane's previous slip, so on a line valid on every cycle the
       second, fourth and every later even slip of a lane realign the group. At the OTU4 rate the
       line is idle on about 18 percent of the cycles, so there every slip is absorbed as in the
       first row
   * - A write lost in a deskew buffer
     - Lane alignment ends at once, every word read after the lost write leaves with alignment
       off, and the group realigns. The skew error event pulses under the rule for skew beyond 120. The
       second-slip rule keeps a write from being lost, and the lane receiver's checker asserts that
       none is

The deskew buffers are built from one-port memories and are read only while lane alignment is
declared. A write that meets a read of its bank waits for the bank's next free cycle. After a slip on
a line valid on every cycle a waiting write can stay there until the next idle cycle, and a second
slip before then could lose it, which is why that slip realigns the group. The second-slip rule is
exact to the cycle:

.. list-table:: Second-slip rule
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Meaning
   * - Slip
     - A lane relock accepted while lane alignment is declared, the cycle in which the lane slip event
       pulses
   * - Idle line cycle
     - A cycle with no line word (``line_rx_valid`` low) as seen at the lane receiver's input, no
       earlier than the cycle of the lane's previous slip and at least three cycles before the new one
   * - Cleared
     - A loss of lane alignment between the two slips counts as an idle line cycle

Frame and multiframe alignment
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Rule
   * - OOF
     - Five consecutive errored FAS (any of the six bytes wrong, or no lane alignment)
   * - IF
     - Two consecutive correct FAS
   * - LOF
     - Set when OOF still holds ``LOF_SET`` frame starts after the frame that declared it, cleared when
       IF still holds ``LOF_CLR`` frame starts after the frame that declared it (both 2568 after reset,
       the G.798 3 ms)
   * - OOM
     - Five consecutive MFAS values that differ from the multiframe flywheel
   * - IM
     - Two consecutive MFAS values in sequence at a new alignment
   * - LOM
     - Set and cleared as LOF with ``LOM_SET`` and ``LOM_CLR``

The security layer and the fast client squelch follow IF and IM. LOF and LOM are the integrated defects
for alarms and consequent actions. The security multiframe position comes from the multiframe flywheel,
so one errored MFAS byte changes nothing. The receiver keeps its own 408-word grid, and a frame start
that the lane unit does not confirm with ``sof`` counts as an errored FAS.

The grid starts on the first line word taken after reset and moves only to a frame start that the lane
unit gives on a lane-aligned word. The receiver leaves reset in OOF and OOM, and frame 0 of its grid
counts as the frame that declared both. If the lanes never align after a reset, LOF therefore sets
on frame start ``LOF_SET`` of the grid, ``LOF_SET`` x 408 valid line words after the hold ends, and LOM
sets on frame start ``LOM_SET``. With ``LOF_SET`` at 15 and the line valid on 82 percent of the cycles,
that is about 7,450 ``clk`` cycles plus the receive latency.

Scrambling
----------

The line is scrambled with the G.709 frame-synchronous sequence, generator ``1 + x + x^3 + x^12 +
x^16``, with the register set to all ones at the most significant bit of the MFAS byte. The FAS bytes are
not scrambled. Scrambling follows FEC encoding on transmit, and descrambling precedes decoding on
receive.

FEC
---

The code is the G.709 RS(255,239) over GF(2^8) with ``p(x) = x^8 + x^4 + x^3 + x^2 + 1`` and a
generator with roots ``alpha^0`` to ``alpha^15``. Codeword ``k`` (0 to 15) of a row holds the row bytes
``b`` with ``b mod 16 = k``, and its first byte is the highest-degree coefficient. Parity fills row bytes
3824 to 4079.

A codeword is decodable when the Berlekamp-Massey locator has degree at most 8, equal to the register
length, with that many distinct nonzero roots. A decodable codeword is corrected and its corrected
symbols are counted. Any other codeword leaves unchanged and is counted once as uncorrectable, and its
bytes are marked for the security layer. With correction disabled the counts are the same and no byte
changes. A partial row after reset or after a jump of the receive grid passes unchanged and uncounted.
A double error in the decoder's row buffer marks the 8 bytes of its 64-bit group (all 40 bytes of the
word when it hits the sideband group).

Security layer
--------------

A security multiframe (SMF) is the 16 frames with MFAS[3:0] = 0 to 15, and it is one AES-256-GCM
message. The IV is the 32-bit association identifier (AID, a register at each end, never transmitted)
followed by the 64-bit SMF counter, big-endian.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Definition
   * - J0
     - ``IV || 00000001``, used for the tag mask
   * - Counter blocks
     - Payload block ``b`` (0 to 951) of frame ``f`` (0 to 15) uses ``IV || (2 + 952 f + b)``
   * - Plaintext
     - Columns 17-3824 of the 16 frames in line order, 243,712 bytes. A row holds 238 blocks, which
       start at row bytes ``16 + 16 j`` and never cross rows
   * - AAD
     - 170 bytes (11 blocks, the last zero-padded). For each frame in order, its columns r1c15, r1c16,
       r2c15, r2c16, r3c10, r3c11, r3c15, r3c16, r4c15, r4c16 (OPU overhead, PM TTI and PM BIP-8), then
       the 10-byte header of this SMF
   * - Rewritable bytes
     - PM byte 3 (row 3 column 12: BEI, BDI and STAT) is left out of the AAD, because maintenance
       signal insertion rewrites its STAT bits
   * - Tag
     - The standard 128-bit GCM tag over the AAD and the ciphertext

The result is plain AES-256-GCM with a 12-byte IV, so any GCM implementation reproduces ciphertext and
tag from the key, AID, counter, AAD and plaintext.

Security overhead
~~~~~~~~~~~~~~~~~

The 10 security overhead bytes of a frame are taken in this order: row 2 columns 1-2, row 3 columns
13-14, row 4 columns 9-14.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Frame of SMF n
     - Contents
   * - 0
     - Tag of SMF n-1, bytes 0 to 9
   * - 1
     - Tag of SMF n-1, bytes 10 to 15, then four zero bytes
   * - 2 to 13
     - Zero
   * - 14 and 15
     - Header of SMF n+1, one copy each, or zero when no slot is ready

The header is 10 bytes: byte 0 holds the version (4'h1) in bits 7:4 and the key index in bit 0, bytes
1 to 8 hold the counter big-endian, and byte 9 is zero. The header travels one SMF ahead, because row 1
of frame 0 carries payload before any overhead byte of that frame and the receiver must know the key and
counter before the first payload byte arrives. The tag of an SMF that was not encrypted, or that broke,
is sent as zero.

Transmit rules
~~~~~~~~~~~~~~

In bypass mode the payload passes in clear and the security overhead is zero. In secure mode the rules
below apply. Words already inside the transmitter when secure mode is set leave as ODU-LCK (or ODU-AIS
in a break), never in clear.

- Each key slot has its own running counter, set when a key is loaded into the slot with its starting
  value. The header for SMF n+1, sent in frames 14 and 15 of SMF n, names the active slot and takes that
  slot's next counter at word 0 of frame 14. A counter value is used once under a key, even when its
  SMF later breaks.
- SMF n+1 is encrypted only when its header was sent naming a slot that was ready and the slot is still
  ready at its start. Every other SMF carries ODU-LCK (payload and ODU overhead 55, PM STAT 101) and no
  payload byte ever leaves in clear.
- A change of the active slot register takes effect at the first SMF whose header has not yet been
  sent. A change to a slot that is not ready is refused and the old slot stays active.
- Loading the active transmit slot is refused while it holds a key (see the register map). A load of
  a slot withdraws a header already sent for it, so that SMF carries ODU-LCK, and words in flight under
  that slot leave as ODU-LCK. Zeroize clears both slots at once. Every word already inside the transmit
  pipeline then leaves as ODU-LCK, and no keystream or tag computed with cleared keys leaves the block.
  Zeroize also drops a tag that is due or partly sent in frames 0 and 1, and a header that has taken
  its counter, so the remaining bytes of either go out as zero and that counter stays used.
- The transmit active slot reported in the status is the slot named by the latest header.

Breaks
~~~~~~

In either mode, a misplaced client ``sof`` or a client MFAS out of sequence breaks the SMF in progress.
From the break up to the next SMF start the payload and ODU overhead carry ODU-AIS (all ones), nothing
more is encrypted under the broken SMF's counter, and its tag is sent as zero. A break after the last
payload word of an SMF (word 401 of frame 15) leaves that SMF complete, and its tag is sent. The tag of
an earlier complete SMF, due in frames 0 and 1, is never affected by a break. Headers are still sent in
frames 14 and 15 during a break. The next SMF takes the next counter of its slot. An MFAS jump that lands
on MFAS[3:0] = 0 breaks the SMF that starts there as well, so the break runs to the SMF start after it.
For example a jump from MFAS 7 to 32 sends ODU-AIS in MFAS 32 to 47 and resumes encryption at MFAS 48.

Receive association
~~~~~~~~~~~~~~~~~~~

The receiver decrypts SMF n on the fly with the header it received in SMF n-1 and gives the verdict for
SMF n when the tag arrives in frame 1 of SMF n+1. A header copy is clean when none of its bytes sits in
an uncorrectable codeword. Each slot has a replay floor, which is loaded with the key and moves only on
a passing tag to the counter of the SMF that passed.

A header is acceptable when its slot is ready, its counter is above that slot's floor, and for the same
slot its counter is above that of the SMF still awaiting a verdict. Counters are compared only within a
slot.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - Hunt
     - Takes the latest clean, acceptable header copy of frames 14 and 15 (two clean copies that
       disagree give none) and decrypts the SMF that it names
   * - Sync
     - Decrypts each SMF with the header received in the previous one. The prediction constrains only
       the counter (the previous counter of that slot plus one), so a header with the predicted counter
       is followed at once with the ready slot it names, and a key switch costs nothing. A clean header
       naming the other slot is followed when that slot is empty or loading, and the SMF gets the no-key
       verdict. With no clean copy, the prediction and the last slot are used. A counter that jumps is followed only when the
       next header confirms it
   * - Loss
     - Loss of IF, IM or lane alignment, or a flywheel realignment, ends the SMF in progress as lost
       and drops the header copies received so far. The machine stays in Loss until a word reaches the
       security layer in frame, in multiframe, lane-aligned and not marked as a realignment, and then
       enters Hunt

In Sync a header for the same slot whose counter is not above the last one used is refused as a replay,
and the prediction is kept. The configured number of consecutive failed verdicts (3 after reset)
returns the machine to Hunt, and the count then restarts at zero. Mismatches and replays count toward
it. A mismatch caused by a tag byte in an uncorrectable codeword or by an uncorrectable error in the
receive delay buffer does not, because it blames the line or the memory. The SMF already being
decrypted then finishes and gets its verdict, and a pass returns the machine to Sync. The receive
active slot reported in the status is the slot of the last decrypted SMF.

A mismatch in Sync also returns the machine to Hunt at once, and restarts the count, when the SMF after
the failed one was not decrypted. The failed SMF's slot and counter are then still the last ones used,
and that counter may be forged. Left in place it would refuse every genuine header of its slot as a
replay until the limit. Any mismatch does this, including one that does not count toward the limit.
When the SMF after the failed one was decrypted, a mismatch only counts as above.

Replays count because of a case found by model checking. A forged header names the standby slot with a
high counter, and later the far end genuinely switches to that slot, so its headers count below the
forged one. Without the count, the machine stayed in Sync on replay verdicts for good. The return to
Hunt on a mismatch now ends that case at the verdict of the forged SMF, and the count still returns
Sync to Hunt when the line repeats old headers after a pass.

A receive key load is never refused, because the far end chooses the slot in use. The loaded slot
reads as loading until its keys are ready, and its SMFs get the no-key verdict. The load returns the
machine to Hunt only when it names the slot of the SMF being decrypted or of the next SMF already
announced. Loading the other slot leaves the SMF in progress untouched.

The decision for an SMF is prepared from the association state two ``clk`` cycles before its first word
reaches the receive security layer, and only the readiness of the slot it names is checked in the cycle
of that word. A zeroize, or a load of that slot, that arrives up to and including that cycle makes the
SMF no-key, so no SMF is ever decrypted under a slot being loaded. The Sync fallback to the prediction
(a clean header naming a ready other slot whose counter fails the replay rule) sees a load of that other
slot only two cycles after it. For example, when the right key for the other slot arrives two cycles
before the first word, the SMF follows its header and gets no-key, but when it arrives one cycle before,
the SMF is decrypted under the old slot and fails as a mismatch. In both cases the next SMF passes.

A loss reaches that decision without delay. When a loss word arrives in the cycle just before the
first word of an SMF, that SMF is not decrypted and gets no verdict, because its header copies arrived
before the loss. For example, a flywheel realignment that marks word 407 of frame 15 right after word
401 ends that SMF as lost, and when word 0 of frame 0 follows in the next cycle, the new SMF leaves as
received. Hunt then takes its copies in frames 14 and 15, and the SMF after it passes.

.. list-table:: Verdicts
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Given when
   * - Pass
     - The received tag equals the computed tag
   * - Mismatch
     - The tags differ, a received tag byte sits in an uncorrectable codeword, or a word of the SMF
       had an uncorrectable error in the receive delay buffer
   * - Replay
     - The header named a counter that the replay rule refuses
   * - No key
     - The header named a slot that is empty or loading
   * - Lost
     - The SMF was broken by a loss before its end

An SMF for which Hunt found no usable header gets no verdict. An SMF that is not decrypted leaves as
received. With the failure action enabled, the client receives ODU-AIS during any undecrypted SMF and
from the frame after a failed verdict up to the frame that carries the next pass. This is decided
at word 0 of each client frame. A frame carries ODU-AIS when its word 0 was not decrypted, or when a
failed verdict was latched before its word 0 left the receive security layer. Verdicts are given in
frame 1 after its word 0 has left, so when SMF n fails and SMF n+1 passes, frames 2 to 15 of SMF n+1
and frames 0 and 1 of SMF n+2 carry ODU-AIS, and frame 2 of SMF n+2 reaches the client decrypted.
Likewise, after a replayed SMF in Sync, which is not decrypted, frames 0 and 1 of the next SMF reach
the client decrypted, and ODU-AIS for the replay verdict starts with its frame 2.

For example, a forged header with a high counter accepted in Hunt costs two SMFs. The forged SMF fails
as a mismatch, the next genuine header is refused as a replay because its counter is below that of the
forged SMF still awaiting its verdict, and passes resume with the third SMF.

The same forged header costs two SMFs when Hunt takes it just before a pass. Say Hunt decrypts SMF n-1
with a genuine header and takes a forged header for SMF n. The pass of SMF n-1, given in frame 1 of SMF
n, moves the machine to Sync with the forged counter as the last one used, so the genuine header for
SMF n+1 is refused as a replay. The mismatch of SMF n in frame 1 of SMF n+1 then returns the machine to
Hunt, because SMF n+1 was not decrypted. Hunt takes the genuine header for SMF n+2, and that SMF passes,
whatever the mismatch limit.

Security delay buffers
~~~~~~~~~~~~~~~~~~~~~~

Each direction holds every word for the AES latency while its keystream is computed. With an AES
pipeline of ``L`` cycles from counter block to keystream (``KD_AES_DEPTH``, 16 at present), a word
leaves the security layer exactly ``L + 2`` cycles after it entered, valid or not. The word and its
sideband are kept in a circular buffer behind the RAM wrapper, written on every cycle and read
``L - 2`` cycles later. It has ``L - 1`` entries rounded up to a power of two, which gives 16 at
present and 32 for a pipeline of two stages per round (``L`` = 30). Both directions take ``L`` from
the include that sets the AES pipeline. Elaboration stops when the buffer would need more than 32
entries (``L`` above 33) or when the second copy of the keystream latency (``KD_AES_LAT``) differs
from the AES pipeline's own. Each entry holds the word as five SECDED (72,64)
groups, group ``g`` covering bytes ``8g`` to ``8g + 7``, and the 70-bit sideband as one (78,70) group.
The valid bit, the word's treatment (encrypt, decrypt, LCK, kill) and the word's position stay in
flops as well. The valid bit and the treatment can change while the word waits, and the position must
survive an uncorrectable sideband.

A single error in any group is corrected, and the word leaves as if nothing had happened. A word read
with an uncorrectable error in at least one group is never delivered as good:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Direction
     - Word with an uncorrectable error
   * - Transmit
     - Leaves as ODU-LCK whatever the mode (payload and ODU overhead 55). The security overhead
       bytes are generated as usual. The GHASH of the SMF it belongs to is abandoned, so that SMF's tag
       is sent as zero and the far end fails it as a mismatch. The rest of the SMF is still encrypted
       with its own keystream, and the next SMF is not affected
   * - Receive
     - Leaves with the payload and ODU overhead all ones (the ODU-AIS pattern) and the security
       overhead zero, whatever the mode. The SMF it belongs to fails its verdict as a mismatch, whether
       its tag matches or not, and the failure action follows as for any failed verdict
       (ODU-AIS from the frame after the verdict up to the next pass, when enabled)

In both directions a word 0 with an uncorrectable error also leaves with the FAS (F6 F6 F6 28 28 28),
the MFAS of its sideband and zero in row 1, columns 8-14, and its FEC area is left as read, because
the encoder or the client side overwrites it. An SMF is the one whose word 0 of frame 0 last left the
buffer.

When the sideband group itself is uncorrectable, the word keeps its position from the flop copy: the
frame start, word index, MFAS, the IF, IM and lane alignment bits and the break bit leave exactly as
they entered. Its frame number is copied from the previous valid word and all its bytes are flagged as
bad. The word is handled as uncorrectable, so the SMF it belongs to fails as above, and the frame grid
never moves because of it. This matters for the first word after a break, a grid move or a
realignment, whose position does not follow from the word before it. For example, when a receive
realignment marks word 407 of frame 15 right after word 401 and that word's sideband is uncorrectable,
it still leaves as word 407 with its break bit set, and word 0 of the next frame follows as usual.

A word that counts a single error in any group raises ``ev_ecc_corr`` once, and a word with an
uncorrectable error in any group raises ``ev_ecc_uncorr`` once (a word can raise both). These feed the
counters ``CNT_STX_ECC_CORR``, ``CNT_STX_ECC_UNCORR``, ``CNT_SRX_ECC_CORR`` and ``CNT_SRX_ECC_UNCORR``
and the sticky alarms of the same names. Only valid words are checked and counted, and the buffer is
not cleared by a reset, so its first reads after reset, which are of words never marked valid, count
nothing.

The ``INJECT`` bits ``STX_ECC_SINGLE`` and ``SRX_ECC_SINGLE`` invert bit 7 of byte 0 of the next
valid word written into that direction's buffer, and the ``_DOUBLE`` bits invert bits 7 and 6 of byte
0. The error sits in data group 0, so injection reaches the class of the word it lands on: the FAS in
word 0, the security overhead in word 102 and the payload in words 1 to 94 of each row. For example a
double injection on transmit that lands on word 102 of frame 3 sends that word as ODU-LCK with its
security overhead intact, sends zero as the tag of the SMF in progress, and adds one to
``CNT_STX_ECC_UNCORR``. The same injection on receive delivers that word as all ones apart from its two
zero security overhead bytes, fails the SMF
of frame 3, adds one to ``CNT_SRX_ECC_UNCORR`` and one to ``CNT_VERD_MISMATCH``, and leaves the
mismatch limit count unchanged. Both bits of one direction written together act as a double error. An
injection waits for the next valid word as long as it takes, and a datapath reset drops it.

Overhead processing and consequent actions
------------------------------------------

The transmitter computes SM BIP-8 over columns 15-3824 of frame ``i`` as it leaves the security layer
(the ciphertext) and inserts it in frame ``i + 2``. SM BEI carries the BIP-8 violation count of the
latest frame received, and SM BDI is set during LOF, LOM or loss of lane alignment, and during SM TIM
when ``SM_TTI_CTRL.TIM_ACT`` is set. The receiver checks
SM BIP-8 on the ciphertext and PM BIP-8 on the plaintext, both with the same frame offset of two, and
reports far-end BEI (values 9 to 15 count as zero) and BDI. PM STAT values 111 (ODU-AIS), 101 (LCK) and
110 (OCI) are declared when seen in three consecutive frames. BIP-8 counts pause across a flywheel
realignment, BEI counts do not. The PM counts also pause while ODU-AIS, LCK or OCI is declared, but
the SM counts do not. The first two frames after reset carry SM BIP-8 00.

The client receives ODU-AIS (all ones in the ODU overhead rows 2-4, columns 1-14, and in columns
15-3824 of every row) while the receiver is not in frame, not in multiframe or without lane alignment,
during LOF, LOM and incoming ODU-AIS, after a failed verdict when the failure action is enabled,
during SM or PM TIM when its ``TIM_ACT`` is set, and during the trail signal fail of a TCM sink with
``AIS_EN`` set (see `Tandem connection monitoring`_).
ODU-AIS starts and ends on client frame boundaries and is decided at word 0 of each frame. The
failure action counts as it stands at that word 0 (see `Receive association`_), and every other
condition counts when it was present at any time since the previous word 0. From reset up to the
first word 0 the client receives ODU-AIS. The FAS and MFAS are always delivered.

Tandem connection monitoring
----------------------------

The block carries the six ODU tandem connection monitoring levels of G.709, clause 15.8.2.2, and
works on them as the line sees them. On transmit each level is either passed from the client or
sourced by the block, after the SM insertion and after encryption. On receive each level is passed,
monitored or terminated, after the SM check and before decryption. The BIP-8 of a level covers
columns 15-3824, which is exactly what the SM BIP-8 covers, so both directions use the SM BIP-8
calculator for every level. Every TCM field and the PM&TCM byte lie outside the AAD, so sourcing or
terminating a level never changes a tag.

The line carries ciphertext. A tandem connection that is opened upstream of our transmitter over the
plaintext and closed downstream of the far receiver therefore passes through both blocks with its
level transparent at both ends, and checks correctly at its own sink after decryption. Such a
connection cannot be monitored on the line, because its BIP-8 covers plaintext, and a monitor set on
it would count BIP-8 violations in every frame.

Field positions
~~~~~~~~~~~~~~~

Level ``k`` (1 to 6) is TCMk. In bit vectors and register fields level ``k`` is index ``k - 1``
(bit 0 is TCM1). Bit 1 of an overhead byte in G.709 is its most significant bit, so bit ``n`` of byte
``b`` of word ``w`` is data bit ``319 - 8b - (n - 1)`` of that word.

.. list-table:: Positions (G.709, clauses 15.8.2.1 and 15.8.2.2)
   :header-rows: 1
   :widths: 30 20 20 30

   * - Field
     - Row, columns
     - Word, bytes
     - Note
   * - SM TTI
     - 1, 8
     - 0, 7
     -
   * - PM&TCM
     - 2, 3
     - 102, 2
     - Bit ``k`` (1 to 6) is DMtk, bit 7 DMp, bit 8 reserved
   * - TCM ACT
     - 2, 4
     - 102, 3
     - Passed on both sides
   * - TCM6 (TTI, BIP-8, third byte)
     - 2, 5-7
     - 102, 4-6
     -
   * - TCM5
     - 2, 8-10
     - 102, 7-9
     -
   * - TCM4
     - 2, 11-13
     - 102, 10-12
     -
   * - TCM3
     - 3, 1-3
     - 204, 0-2
     -
   * - TCM2
     - 3, 4-6
     - 204, 3-5
     -
   * - TCM1
     - 3, 7-9
     - 204, 6-8
     -
   * - PM TTI
     - 3, 10
     - 204, 9
     -

.. list-table:: Third byte of a TCM field
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Data bits
     - Field
   * - 1-4
     - 7:4
     - BEI/BIAE. 0000 to 1000 count 0 to 8 BIP-8 violations, 1011 is BIAE, and every other value
       counts as zero (G.709, table 15-6)
   * - 5
     - 3
     - BDI
   * - 6-8
     - 2:0
     - STAT: 000 no source (LTC), 001 in use, 010 in use with IAE, 011 and 100 reserved, 101
       ODU-LCK, 110 ODU-OCI, 111 ODU-AIS

Modes
~~~~~

Each level has a transmit mode, a receive mode and a delay measurement mode in its ``TCM_CTRLk``
register (see the register map). The two directions of one level in this block are paired: the
receive side feeds BEI, BIAE and BDI to the transmit side of the same level.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Setting
     - Value
     - Behaviour
   * - ``TX_MODE``
     - 0 transparent
     - The client's three bytes of the level pass unchanged
   * -
     - 1 source
     - The block writes the level's three bytes in every frame (below)
   * - ``RX_MODE``
     - 0 transparent
     - The three bytes pass, nothing is checked or reported, and the level's status reads zero
   * -
     - 1 monitor
     - The level is checked and reported, its bytes pass, and it never acts
   * -
     - 2 sink
     - The level is checked and reported, its three bytes leave toward the client as zero, and its
       trail signal fail drives the enabled consequent actions
   * -
     - 3
     - Reserved, acts as transparent
   * - ``DM_MODE``
     - 0 pass
     - The client's DMtk bit passes
   * -
     - 1 loopback
     - DMtk carries the bit received on this level (see `Delay measurement`_)
   * -
     - 2 originate
     - DMtk carries the level's own measurement bit
   * -
     - 3
     - Reserved, acts as pass

On receive the block never changes a DMti bit, DMp, bit 8 or TCM ACT, whatever the modes. A level's
modes take effect at the next frame boundary of their direction: a new mode is sampled with word 0
of a frame and applies to the whole of that frame.

Qualification
~~~~~~~~~~~~~

A received frame is qualified when its words 0, 102 and 204 and word 0 of the next frame arrive in
that order, each in frame (IF), in multiframe (IM) and lane-aligned, none marked as the first word
after a realignment, and both words 0 carry the FAS (F6 F6 F6 28 28 28 in bytes 0 to 5). The block
reads the SM TTI byte from word 0, TCM6 to TCM4 and the PM&TCM byte from word 102, and TCM3 to TCM1
and the PM TTI byte from word 204. It applies them all when word 0 of the next frame confirms the
frame, and drops them when any of the four words fails.

An unqualified frame counts nothing, and it leaves every persistence count, accepted value,
looped-back DMti bit and trail trace count as it was. It ends a running delay measurement as failed.
No byte of it goes to the trail trace acceptance.

The rule is aimed at the first frames of a lane cut. Before OOF is declared the words are fill that
repeats from frame to frame, and without the rule a fill pattern would be accepted as a STAT value, a
DMti bit or a trace. The lane unit stops marking words as aligned within about 64 lane words of the
first lane FAS miss, so the frame in which a cut starts after word 0 is the only one whose three words
can all be marked aligned while 102 or 204 already carries fill. The next frame's word 0 then carries
fill in place of the FAS, which is why the confirmation waits for it.

Level source
~~~~~~~~~~~~

A level whose ``TX_MODE`` is source writes its three bytes in every frame, also while the frame
carries ODU-AIS after a break or ODU-LCK, as the G.798 source does, so the far sink sees its tandem
connection in use and reads the maintenance signal from the PM STAT.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value written
   * - TTI
     - Byte ``MFAS[5:0]`` of the level's transmit trace, or 00 while that trace is not valid (see
       `Trail trace`_)
   * - BIP-8
     - The BIP-8 of columns 15-3824 of the frame two before, as the SM BIP-8, inverted once when
       ``INJECT`` asks for it (below)
   * - BEI/BIAE
     - 1011 while the paired receive level is a sink and declares IAE. Otherwise the BIP-8
       violations (0 to 8) of the latest qualified frame checked by the paired receive level when it
       is a sink, and 0000 when it is a monitor or transparent
   * - BDI
     - 1 while the paired receive level is a sink with ``BDI_EN`` set and declares trail signal fail
   * - STAT
     - 001, or 010 for 16 frames after a transmit break starts (below)

The first two frames after reset carry BIP-8 00, as for SM. The transmit grid flags every word of a
break (a misplaced client ``sof`` or a client MFAS out of sequence, up to the next SMF start, see
`Breaks`_), and the transmitter is in a break from reset up to the first SMF start. A break starts at
a flagged word whose previous word was not flagged, and at the first word after reset. From there the
next 16 STAT bytes of every sourced level carry 010: in the frame of that word when the level's STAT
byte comes after it, and otherwise from the next frame. A break that starts during those frames
starts the 16 again. For example a client MFAS jump at word 0 of a frame gives 010 in that frame and
the 15 after it, in every sourced level, however long the break itself lasts.

Each bit of the ``INJECT`` field ``TCM_BIP`` (bit 13 for TCM1 to bit 18 for TCM6) inverts that
level's BIP-8 byte once, in the next frame whose BIP-8 byte of that level the source writes. A bit for a level that is not sourced waits
until the level is sourced, and a datapath reset drops it. The BIP-8 of the SM and of every other
level is not touched.

Sink and monitor
~~~~~~~~~~~~~~~~

A monitor and a sink check a level alike. Only qualified frames are used.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Item
     - Rule
   * - BIP-8
     - The received BIP-8 byte of frame ``i + 2`` is compared with the receive calculator's BIP-8
       of frame ``i``, and the differing bits (0 to 8) are the level's near-end count for that frame.
       The check is skipped, with a count of 0, where the SM check is skipped (across a receive
       realignment and for two frames after reset) and while the level declares LTC, AIS, LCK or OCI
   * - BEI
     - Values 1 to 8 of BEI/BIAE add to the level's far-end count. Values 9 to 15 count as 0. The
       count pauses while BIAE, LTC, AIS, LCK or OCI is declared
   * - BIAE
     - Declared when BEI/BIAE is 1011 in 3 consecutive qualified frames, cleared when it is any
       other value in 3 consecutive qualified frames
   * - BDI
     - Set and cleared after 5 consecutive qualified frames with the same value, as SM BDI
   * - STAT
     - A value is accepted when it arrives in 3 consecutive qualified frames. The accepted value
       declares LTC (000), IAE (010), LCK (101), OCI (110) or AIS (111). The values 001, 011 and 100
       declare none
   * - TIM
     - The level's trail trace mismatch from the trail trace unit (see `Trail trace`_)
   * - Trail signal fail
     - TSF = LTC or AIS or LCK or OCI or (TIM and ``TIM_ACT``) or LOF or LOM or loss of lane
       alignment

Before the first accepted value, and after a reset, the accepted STAT is 001 and no defect is
declared. A frame is counted or skipped by the defects as they stood before that frame was applied, so
the frame that completes the acceptance of LTC, AIS, LCK, OCI or BIAE is still counted and the frame
that clears one is still skipped.

A sink acts on its trail signal fail with two enables of ``TCM_CTRLk``:

- ``AIS_EN``: the client receives ODU-AIS while TSF is declared, through the same frame-aligned
  squelch as the existing consequent actions (see `Overhead processing and consequent actions`_).
- ``BDI_EN``: the paired level source sets BDI while TSF is declared.

A monitor never acts and sends nothing back: it raises neither ODU-AIS nor BDI, and its paired source
sends BEI 0000 and BDI 0. Its status, alarms and counters work as for a sink.

Mode changes
~~~~~~~~~~~~

A receive mode change takes effect with word 0 of the next frame at the receive stage. The mode
sampled with word 0 of a frame decides how that frame's bytes are used, also when word 0 of the next
frame confirms it under a new mode. A level that
enters monitor or sink from transparent starts from the reset state: accepted STAT 001, no LTC, IAE,
LCK, OCI, AIS, BIAE or BDI, and all persistence counts at zero. Its first BIP-8 check is made on the
first qualified frame after the change, because the calculator runs whatever the mode. It can
therefore declare a defect at the earliest on the third qualified frame after the change, and BDI on
the fifth. A change between monitor and sink keeps every accepted value and count, and only starts or
stops the zeroing and the consequent actions. A level that returns to transparent clears its status,
its TSF and its actions at that word 0.

A transmit mode change takes effect with word 0 of the next frame at the transmit stage, so the three
bytes of a level in one frame are either all the client's or all the source's.

Delay measurement
~~~~~~~~~~~~~~~~~

Delay measurement follows G.709, clause 15.8.2.2. DMtk is a constant bit that the originating end
inverts to start a two-way measurement, the far end loops it back, and the originating end counts
frames until the new value returns. Each level has its own ``DM_MODE``. In loopback and originate
mode the block writes the level's DMtk bit in every frame, also during ODU-AIS or ODU-LCK, whatever
the level's ``TX_MODE``.

In loopback mode every transmitted frame carries the DMtk bit of the latest qualified received frame,
as received, with no persistence filter, so the far end's figure never contains our filter. The bit
is read whatever the level's receive mode, and it is 0 until the first qualified frame after reset.
The looped-back bit changes when word 0 of the next frame confirms the received frame, and a frame
whose word 102 leaves the transmit stage at least 2 cycles after that word 0 left the receive stage
carries the new bit.

In originate mode the level sends its own measurement bit, which is 0 after reset. A ``DM_START``
command for level ``k`` is taken when the level's ``DM_MODE`` is originate and no measurement of
that level is running. Taking it sets ``DM_RUNNING`` and clears ``DM_DONE``, ``DM_FAILED`` and the
result. The bit is inverted from the next frame whose word 102 enters the transmit stage, which is
frame 0 of the measurement, and keeps its new value after the measurement ends, as G.709 requires.

The measurement counts transmit frames: the count is 0 at frame 0 and goes up by one in every cycle
in which word 102 of a later frame leaves the transmit stage. The paired receive side watches the
DMtk bit of every qualified frame. When word 102 of a frame with the new value leaves the receive
stage and the qualified frame before it carried the old value, the count of that cycle is taken as
the candidate, an increment in the same cycle included. The candidate counts only once word 0 of the
next frame has confirmed its frame as qualified. The result is the candidate once three
consecutive qualified frames, starting with the candidate frame, have carried the new value. A
qualified frame with the old value before that drops the candidate, and the next frame with the new
value takes a fresh one. The persistence therefore only confirms the figure and adds nothing to it.

.. list-table:: End of a measurement
   :header-rows: 1
   :widths: 40 60

   * - Event while running
     - Result
   * - Third consecutive qualified frame with the new value
     - ``DM_DONE``, ``DM_RESULTk`` holds the candidate
   * - An unqualified received frame, or LOF, LOM or loss of lane alignment declared
     - ``DM_FAILED``, no result
   * - The count would pass 65535 (the specification's limit, about 76 ms)
     - ``DM_FAILED``, no result
   * - ``DM_MODE`` of the level leaves originate
     - ``DM_FAILED``, no result
   * - Datapath reset
     - The measurement is dropped and every status bit reads zero

``DM_RUNNING``, ``DM_DONE`` and ``DM_FAILED`` are never set together. A done and a failed event each
set their alarm bit once. A start is refused while the level's measurement runs, as the register map
describes, and a start that reaches the datapath while the level is running or not in originate mode
(after a configuration change in flight) is ignored and changes nothing.

The count is fixed by port events, so a testbench can compute the expected result exactly. Let
``t(f)`` be the cycle in which ``client_tx`` takes word 102 of transmit frame ``f`` of the transmit
grid, with frame 0 as above, and let ``r`` be the cycle in which ``client_rx`` delivers word 102 of
the received frame that gave the result. Then

   result = number of frames ``f >= 1`` with ``t(f) + P_TX <= r - P_RX``

.. list-table:: Pipeline offsets in the count
   :header-rows: 1
   :widths: 20 15 65

   * - Offset
     - Cycles
     - Path
   * - ``P_TX``
     - 24
     - ``client_tx`` to the word leaving the transmit stage: frame generator 3, transmit security
       layer 18 (``L + 2`` with ``L`` = 16), SM stage 1, TCM transmit stage 2
   * - ``P_RX``
     - 20
     - The word leaving the receive stage to ``client_rx``: receive security layer 18, PM stage and
       client output 2

Both offsets are fixed in cycles, because no unit between the TCM stages and the client ports counts
its delay in valid words. They change with the AES pipeline depth ``L``. The line side is left out
because the lane transposes and the decoder count their delay in valid words. Frame 0 is seen at the
far end as the first frame whose DMtk bit is inverted. For example, with 100 frames of line delay
each way and the far end looping back, the result is 200 plus the share of the two blocks' pipelines,
of the far end's wait for the confirming word 0 and of its wait for its next word 102. From the
latency figures of the README that share comes to roughly two to three frames.

A lane cut at the far end's receive freezes its looped-back bit, so the far end keeps sending the old
value during the cut. The originating end cannot tell this from delay. When the cut comes before the
far end has seen the new value, the measurement completes after the far end recovers, and its result
includes the outage. It never completes on a bit taken from fill.

Trail trace
-----------

Every trail trace is the 64-byte multiframe of G.709, clause 15.2, carried one byte per frame with
byte ``MFAS[5:0]`` in the frame whose MFAS is ``MFAS``: SAPI in bytes 0-15, DAPI in bytes 16-31 and
operator-specific bytes in 32-63. The block sources the SM trace and the trace of every sourced TCM
level, and it accepts the received traces of the SM, the PM and all six TCM levels. The tables sit in
the datapath in RAM, and software reaches them through an indirect window in the register map.

.. list-table:: Layers
   :header-rows: 1
   :widths: 12 18 35 35

   * - Index
     - Layer
     - Transmit
     - Receive
   * - 0
     - SM
     - Sent in every frame
     - Accepted, TIM
   * - 1
     - PM
     - None, the client's PM TTI passes
     - Accepted, TIM
   * - 2 to 7
     - TCM1 to TCM6
     - Sent while the level is sourced
     - Accepted, TIM

.. list-table:: Tables
   :header-rows: 1
   :widths: 20 15 20 45

   * - Table
     - ``TABLE``
     - Bytes per layer
     - Written by
   * - Transmit
     - 0
     - 64
     - Software (layers 0 and 2 to 7)
   * - Expected
     - 1
     - 32 (SAPI, DAPI)
     - Software (layers 0 to 7)
   * - Accepted
     - 2
     - 64
     - The acceptance only, read-only to software

Transmit
~~~~~~~~

The bytes of a frame are fetched by the MFAS that the frame generator takes from the client for that
frame at word 0. The fetch is made before that word reaches the SM TTI position, so every transmitted
frame with MFAS ``m`` carries byte ``m[5:0]`` of each sourced trace, also across a client MFAS jump.
For example, after a jump from MFAS 7 to 32 the frame with MFAS 32 carries byte 32 of every trace. A
layer whose transmit table is not valid sends 00 in every frame, which is the release 1.0 SM
behaviour.

A grid restart (the first client ``sof`` after a reset, or a grid move) cuts the running frame short,
and the next fetch can then be requested while the cut frame's fetch is still being read. The new
fetch replaces the old one, so the frame after the restart always carries its own bytes, and the cut
frame can carry 00 in place of its trace bytes.

Each frame carries its bytes as they stood in the table when that frame's fetch was made. A
``TTI_WRITE`` that lands in the cycle of a fetch of the same byte lands after it, so the fetch reads
the old byte. When software rewrites a trace in mid-multiframe, the bytes ahead of the current MFAS
go out new in the same multiframe and those behind it go out new from the next one, so the far end
sees one multiframe that mixes the two traces and accepts the new trace at the end of the third
multiframe sent wholly after the last write. ``TTI_VALIDATE`` and ``TTI_INVALIDATE`` take effect from
the next fetch in the same way.

Acceptance
~~~~~~~~~~

Only bytes of qualified frames (see `Qualification`_) are taken, all eight layers in every such
frame, whatever the levels' modes. A multiframe is complete when its 64 frames, MFAS[5:0] = 0 to 63,
were all qualified and came with consecutive MFAS values. A complete multiframe that equals the one
before it byte for byte extends a run, and any other complete multiframe starts a new run of one. An
incomplete multiframe ends the run, so the next complete one starts from one again. At the end of
every complete multiframe that makes the run three or longer, the multiframe becomes the layer's
accepted trace, the layer's ``RX_VALID`` bit sets, and TIM is evaluated.

So a stable trace is accepted again at the end of every multiframe, and a change of trace is accepted
at the end of the third complete multiframe that carries it. The candidate and accepted copies swap by
a pointer. A window read of the accepted table returns the copy accepted in the cycle of its RAM
read, so software that reads a trace while it changes can see bytes of both, and should read it twice
and compare.

TIM
~~~

The expected table holds the SAPI in bytes 0-15 and the DAPI in bytes 16-31 of each layer. TIM is
evaluated at each acceptance by comparing the accepted trace with the expected bytes that the layer's
``TIM_MODE`` selects, as the mode and the bytes stand when the multiframe is accepted. The comparison
is made while the first frame of the next multiframe passes, and TIM takes its new value before word
0 of the second frame arrives. A window write that lands during a comparison may or may not be seen by
it.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - ``TIM_MODE``
     - Compared
     - Note
   * - 0
     - Nothing
     - TIM reads 0
   * - 1
     - SAPI, bytes 0-15
     -
   * - 2
     - DAPI, bytes 16-31
     -
   * - 3
     - SAPI and DAPI
     -

TIM is declared when any compared byte differs and cleared when all are equal. The evaluation is made
only while the expected table and the accepted trace are both valid and the mode is not 0, and in
any other state TIM reads 0 and the last result is dropped. An accepted trace whose compared bytes
are all zero, which is what a source sends while its table is not valid, gives no TIM, so a far end
that has just been reset does not squelch our client while software reloads it. A change of
``TIM_MODE`` or of the expected bytes therefore shows at the end of the next complete multiframe of
a stable trace, at most 65 frames after the change has landed.

.. list-table:: TIM actions
   :header-rows: 1
   :widths: 20 20 60

   * - Layer
     - Enable
     - Action while TIM is declared
   * - SM
     - ``SM_TTI_CTRL.TIM_ACT``
     - ODU-AIS to the client and SM BDI to the far end
   * - PM
     - ``PM_TTI_CTRL.TIM_ACT``
     - ODU-AIS to the client
   * - TCMk
     - ``TCM_CTRLk.TIM_ACT``
     - TIM counts toward the level's trail signal fail, and the sink's enables act on it

Validity
~~~~~~~~

The RAM keeps its contents through every reset, so each table's validity is held in reset flops.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Bit
     - Set by
     - Cleared by
   * - ``TX_VALID``, per transmit layer
     - ``TTI_VALIDATE`` of table 0
     - ``TTI_INVALIDATE`` of table 0, datapath reset
   * - ``EXP_VALID``, per layer
     - ``TTI_VALIDATE`` of table 1
     - ``TTI_INVALIDATE`` of table 1, datapath reset
   * - ``RX_VALID``, per layer
     - The first acceptance
     - Datapath reset

A ``TTI_WRITE`` leaves the valid bit as it is, so software can rewrite a live trace. After a datapath
reset the cleared ``TX_VALID`` and ``EXP_VALID`` bits are the reload status: the layers send 00 and
report no TIM until software has written and validated their tables again, as it reloads the keys.
A management reset alone leaves the tables and every valid bit as they are.

Window
~~~~~~

Software names an entry with ``TTI_ADDR`` (table, layer, byte) and issues ``TTI_WRITE``,
``TTI_READ``, ``TTI_VALIDATE`` or ``TTI_INVALIDATE`` through ``CMD``. The commands use the command
crossing and run one at a time. The unit serves the transmit fetches first, then the received bytes,
and the window last, one RAM access per cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Result in ``TTI_RDATA``
   * - Read of table 0 or 1
     - The byte as stored, corrected, with ``VALID`` the layer's valid bit. After a datapath reset this
       is the byte written before the reset, unchecked until its word is written again (see
       `Table ECC`_), with ``VALID`` 0
   * - Read of table 2
     - The byte of the accepted copy with ``VALID`` set, or 00 with ``VALID`` clear while
       ``RX_VALID`` is clear (no RAM read is made then)
   * - Read of an uncorrectable word
     - 00 with ``UNCORR`` set
   * - Write
     - ``TTI_RDATA`` is not changed

A read completes, and ``CMD_BUSY`` clears, only once ``TTI_RDATA`` holds its result.

Table ECC
~~~~~~~~~

Each RAM word holds three bytes of one layer with six SECDED check bits: byte ``b`` of a layer sits
in word ``b / 3`` (rounded down) with the other bytes of that word, so a 64-byte layer takes 22 words,
the last holding byte 63 alone, and a 32-byte expected layer takes 11. Writing one byte is a
read-modify-write of its word. A single error is corrected where it is read, and a read-modify-write
writes the word back clean.

Every read that finds a single error adds one to ``CNT_TTI_ECC_CORR`` and sets ``ECC_SINGLE`` in
``TTI_ALARM``. Every read that finds an uncorrectable word adds one to ``CNT_TTI_ECC_UNCORR`` and
sets ``ECC_DOUBLE``. The reads of the transmit table are exactly one fetch per frame for every valid
transmit layer, whatever the level's ``TX_MODE`` (so each byte of a valid layer is read once per
multiframe of 64 frames), and one per window access. A fetch replaced after a grid restart can add
reads of the cut frame's bytes. The expected table and the received copies are read at the unit's own pace, so
their counts are not fixed by the specification beyond growing while an error stays.

A word is checked only once it has been written since the datapath reset ended. The RAM powers up
with any contents and keeps them through a reset, so a word that software has not written since then
may hold anything. The unit reads no word of a received copy that it has not written since the
datapath reset, and it keeps a written bit for every transmit and expected word in reset flops. A
read of a transmit or expected word whose bit is clear takes the three bytes as the RAM holds them,
uncorrected, and counts no error. This holds for every reader: the transmit fetch, the TIM
evaluation, a window read and the read half of a window write. The first table loads after power-up
and after a datapath reset therefore count nothing and raise no ``TTI_ALARM`` bit, whatever the RAM
held, and they take no longer than any other write. For example, the first ``TTI_WRITE`` of byte 4 of
the SM transmit trace after a datapath reset writes bytes 3 and 5 back as they were stored, without
a check, and from then on every read of word 1 is checked. A table that software validates again
after a datapath reset without writing it is sent and compared unchecked until it is written, which
is one more reason to reload every byte.

.. list-table:: Uncorrectable word
   :header-rows: 1
   :widths: 25 75

   * - Read by
     - Effect
   * - Transmit fetch
     - The fetched byte is sent as 00 when the layer is sourced
   * - Received byte
     - The layer's multiframe is incomplete, so its run restarts
   * - TIM evaluation
     - TIM keeps its state for that evaluation
   * - Window read
     - 00 with ``UNCORR`` set
   * - Window write
     - The addressed byte is written and the other two bytes of the word are written back as read,
       so to repair a word software rewrites all three of its bytes

The ``INJECT`` bits ``TTI_ECC_SINGLE`` and ``TTI_ECC_DOUBLE`` arm one error for the next
``TTI_WRITE``, which stores its word with bit 7 (single) or bits 7 and 6 (double) of the word's first
byte inverted after the check bits are computed. Both bits together act as a double error. The armed
error waits for the write as long as it takes, and a datapath reset drops it. The error stays in the
RAM until the word is written again. For example, with a double error armed, a write of byte 4 of
the SM transmit trace leaves word 1 (bytes 3, 4 and 5) uncorrectable: the SM TTI bytes 3 to 5 leave
as 00 in every multiframe, each of those fetches adds one to ``CNT_TTI_ECC_UNCORR``, and window
reads of those bytes return ``UNCORR``.

Resets of levels and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Datapath reset (``rst_n``) alone
     - Management reset (``presetn``) alone
   * - Level receive state (accepted values, persistence, defects, TSF, actions)
     - Cleared, every level starts as after a mode change from transparent
     - Kept, the datapath runs on
   * - Delay measurement
     - Dropped, the originated bits return to 0 and the status and result read zero
     - Kept, a running measurement goes on
   * - Table contents in RAM
     - Kept
     - Kept
   * - ``TX_VALID``, ``EXP_VALID``
     - Cleared
     - Kept
   * - Written bits of the transmit and expected words
     - Cleared, so every word is read unchecked until it is written again
     - Kept
   * - ``RX_VALID``, runs and TIM
     - Cleared. A stable trace is accepted again at the end of the third complete multiframe after
       the hold ends
     - Kept
   * - Armed ``INJECT`` of a table or level
     - Dropped
     - Kept
   * - ``TCM_CTRLk``, ``SM_TTI_CTRL``, ``PM_TTI_CTRL``
     - Kept and handed over again with the configuration set
     - Reset to 0 in the register map, while the datapath keeps its copy until the next handoff
   * - ``TTI_ADDR``, ``TTI_WDATA``, ``TTI_RDATA``
     - Kept
     - Reset to 0

A window command refused during the reset and its release follows the register map's rules
(``DP_READY`` and the edges after ``presetn``). The first ``TTI_READ`` accepted after a datapath reset
returns a transmit or expected byte as it was written before the reset, unchecked, with ``VALID`` 0,
and 00 with ``VALID`` 0 from the accepted table. The first ``TTI_READ`` accepted after a management
reset returns the byte and its valid bit unchanged by the reset.

Key-exchange channel
--------------------

The block carries an authenticated message channel in GCC1 and GCC2, over which the software at the
two ends runs its key agreement. The channel is a datagram service. A message of 1 to 256 bytes with
an 8-bit type arrives whole, authenticated and decrypted, at most once and in the order it was sent,
or not at all, and every loss is counted at one end or the other. Retransmission and the agreement
itself are left to software. The keys that the agreement yields are loaded into the traffic key slots
through the usual registers, so the channel adds nothing to the traffic path.

The channel unit runs in ``pclk``. It holds four message slots per direction, one AES-256-GCM engine
shared by both directions, a framer and a deframer. The datapath side only inserts and extracts four
bytes a frame, and one 32-bit word crosses between the two clock domains in each direction per frame.
The registers are in the register map (`Channel registers`_).

GCC bytes
~~~~~~~~~

GCC1 and GCC2 are row 4, columns 1-4, which are bytes 0-3 of word 306 of every frame. Each direction
has its own enable in ``KEX_CTRL``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Enable
     - Clear
     - Set
   * - ``TX_EN``
     - The client's four bytes pass to the line, as in release 1.0
     - The four bytes come from the channel and the client's bytes are dropped
   * - ``RX_EN``
     - The four received bytes pass to the client, as in release 1.0
     - The four bytes go to the channel and the client gets zeros there

GCC bytes are in neither the AAD of the security layer nor any BIP-8 area (SM, PM and TCM BIP-8
cover columns 15-3824), so the channel never changes a traffic tag or a BIP-8 and needs no secure
mode. An enable takes effect at a frame boundary. All four bytes of a frame come from one source.

On transmit the four bytes of a frame are the next 32-bit word of the framer, byte 0 in bits 31:24
going first. On receive the four bytes of a frame reach the deframer as one word, or as a gap when
the frame was not qualified or any of its four bytes sits in an uncorrectable codeword. A qualified
frame is one whose words 0, 102 and 204 are in frame, in multiframe and lane-aligned, and whose FAS
and the next frame's FAS are right, as for the TCM fields (see `Qualification`_). Word 306 itself must
also have arrived, in frame, in multiframe, lane-aligned and with no flywheel break, or the frame
gives a gap. The word of a gap is never used. The item of a frame is decided when the next frame
starts, so the first frame after a datapath reset gives none. The zeros toward the client are
written ahead of the client squelch, so while the client gets ODU-AIS it sees all ones there too.

Wire format
~~~~~~~~~~~

Each direction is a byte stream, four bytes a frame, framed as octet-synchronous HDLC after RFC 1662
(PPP in HDLC-like framing). Flags (0x7E) separate frames, and inside a frame every 0x7E or 0x7D is
sent as 0x7D followed by the byte XOR 0x20. No other byte is escaped. The sequence 0x7D 0x7E is an
abort. An idle transmitter sends flags.

.. list-table:: Frame, before stuffing
   :header-rows: 1
   :widths: 16 14 70

   * - Bytes
     - Field
     - Contents
   * - 0
     - Type
     - ``KEX_SEND.TYPE``
   * - 1
     - Reserved
     - 0x00
   * - 2-3
     - Length
     - Payload length ``n``, 1 to 256, big-endian
   * - 4-11
     - Sequence number
     - 64 bits, big-endian
   * - 12 to 11+n
     - Ciphertext
     - ``n`` bytes
   * - 12+n to 27+n
     - Tag
     - 16 bytes, byte 0 first
   * - 28+n to 31+n
     - FCS
     - FCS-32

The FCS is the FCS-32 of RFC 1662 over the header, ciphertext and tag: initial value 0xFFFFFFFF,
reflected polynomial 0xEDB88320, bytes fed least significant bit first, and the result complemented
and sent least significant byte first. For example the bytes of the ASCII string "123456789" give
0xCBF43926, sent as 26 39 F4 CB. A receiver that runs the same register over the FCS bytes as well
ends with 0xDEBB20E3 for a good frame.

The framer sends a message as its opening flag, the stuffed bytes 0 to 31+n, and its closing flag.
When another message is ready by the time its closing flag is sent, that flag is also the opening flag
of the next message, so exactly one flag lies between queued messages and a full queue fills every
frame's four bytes. Otherwise flags follow until the next message starts. A message that becomes
ready while the framer sends idle flags starts in the first or second word the framer builds after
that, at any byte position, always after at least one flag.

A message of ``n`` bytes is ``32 + n`` bytes before stuffing and at most ``2 (32 + n) + 1`` on the wire
with its flag. A 256-byte message is 288 bytes before stuffing and at most 577 on the wire, so it takes
73 to 145 frames. The smallest message takes 9 to 17 frames.

Message protection
~~~~~~~~~~~~~~~~~~

Every message is one AES-256-GCM message under the channel key of its direction. The result is
standard GCM with a 96-bit IV, so any GCM implementation (OpenSSL's ``EVP_aes_256_gcm``, for example)
reproduces the ciphertext and tag from the key, IV, header and plaintext.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Definition
   * - Key
     - The transmit channel key at the sender and the receive channel key at the receiver, each loaded
       through the key staging with its own load command (see `Channel key loads`_)
   * - IV
     - ``KEX_TX_ID`` at the sender, ``KEX_RX_ID`` at the receiver, followed by the 64-bit sequence
       number, big-endian. The identifier is taken when the message's job starts
   * - J0 and counter blocks
     - ``J0 = IV || 0x00000001``. Payload block ``b`` (0 to 15) uses ``IV || (2 + b)``
   * - AAD
     - The 12-byte header as sent
   * - Tag
     - ``GHASH(H, AAD, C) XOR E(K, J0)``, all 16 bytes, with ``H = E(K, 0)``

The two ends must set ``KEX_RX_ID`` of one to ``KEX_TX_ID`` of the other. Software loads a different
key for each direction, so the two ends never encrypt under one key and equal identifiers cannot
repeat an IV. The receiver does
not check the reserved header byte itself, since the tag covers it. An ``INJECT`` of ``KEX_TAG``
inverts bit 0 of tag byte 0 of the first message whose transmit job completes after the write was
accepted. The FCS is computed over the inverted tag, so the far end drops the message by its tag.

Sequence numbers and the replay floor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transmit sequence number is set by a transmit channel key load from ``LOAD_CTR`` and read in
``KEX_TX_SEQ``. Each accepted ``KEX_SEND`` gives the message the current value and steps it by one,
also for a message that is later lost. A send while the value is all ones is refused, so the number
never wraps and the last message under a key carries 0xFFFFFFFF_FFFFFFFE. For example, after a load
with ``LOAD_CTR`` = 5 the first message carries 5 and ``KEX_TX_SEQ`` reads 6.

The receive floor is set by a receive channel key load from ``LOAD_CTR`` and read in
``KEX_RX_FLOOR``. A message is accepted only with a sequence number above the floor, and it is checked
twice:

- At the closing flag of a frame whose length and FCS are good, the frame is dropped as a replay if
  its sequence number is at most the larger of the floor and the sequence numbers of every receive job
  queued or running. This is an early filter only.
- When a receive job finds its tag equal, the sequence number is compared with the floor and, if it
  is above, written as the new floor in the same cycle. Otherwise the message is dropped as a replay.
  Only then is the message decrypted.

Receive jobs run in the order their frames closed, so two messages queued together can never both
pass out of order, and the floor moves only on a passing tag, so a forged or corrupted frame can cost
at most its own message. For example, with the floor at 6 the far end sends messages 7 and 8, and
message 7 is corrupted on the line and dropped by its FCS. A recorded copy of message 7 that closes
after message 8's closing flag while message 8's job is still queued is dropped by the early filter
(7 is at most 8). A copy that closes before message 8 is accepted, since message 7 was never
delivered, and message 8 then passes as well. A copy of message 8 after it passed is dropped at once
against the floor of 8.

To load a sender, software must give a starting number above every number used before under the same
key, and to load a receiver a floor below the sender's first number. A management reset clears both
values, so software that wants to reuse a key keeps its own record of ``KEX_TX_SEQ`` and
``KEX_RX_FLOOR``.

Sending
~~~~~~~

Software fills a transmit slot through ``KEX_TX_DATA`` and commits it with ``KEX_SEND``. Every slot
has a state, shown in ``KEX_SLOTS``:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - State
     - Entered when
     - Left when
   * - ``FREE``
     - Reset, zeroize, or the message left the slot
     - It becomes the fill slot
   * - ``FILL``
     - There is no fill slot and this is the lowest-numbered free slot (in the next cycle)
     - ``KEX_SEND`` is accepted
   * - ``QUEUED``
     - ``KEX_SEND`` accepted, transmit job queued
     - The job completes (``READY``) or reads an uncorrectable word (``FREE``)
   * - ``READY``
     - Ciphertext and tag are complete
     - The framer starts the message (``WIRE``)
   * - ``WIRE``
     - The framer built the first word that holds a byte of the message
     - The word with its closing flag is taken by the crossing, or the message is dropped or lost
       (``FREE``)

Each ``KEX_TX_DATA`` write puts four bytes into the fill slot at the next word address, starting from
word 0 when the slot became the fill slot. Byte ``4w + k`` of the message is byte ``k`` of word ``w``,
in bits 31-8k:24-8k. ``KEX_SEND`` gives the length and type, takes the sequence number, queues the
transmit job, and the next free slot becomes the fill slot in the cycle after. Bytes of the written
words beyond the length, and words beyond them, are never sent. There is no way to restart a fill
other than sending it or a zeroize. The refusals of both registers, each counted in
``KEX_CNT_REFUSED``, are listed with the registers.

The transmit job encrypts the slot in place and computes the tag, and the slot turns ``READY``.
Messages go on the wire in the order of their sends. A message counts in ``KEX_CNT_TX_SENT``, and its
slot is freed with the ``TX_FREED`` alarm, in the cycle in which the crossing takes the word that
holds its closing flag. For example, to send the five bytes 01 02 03 04 05 of type 0x21, software
writes 0x01020304 and 0x05000000 (the last three bytes are ignored) to ``KEX_TX_DATA`` and 0x00210005
to ``KEX_SEND``.

Every accepted send ends in exactly one of ``KEX_CNT_TX_SENT``, ``KEX_CNT_TX_DROP_ECC`` and
``KEX_CNT_TX_LOST``, unless a management reset clears the counters first. A message counted as sent has
left the channel unit, but its last two words can still be lost in the datapath side by a datapath
reset or ``TX_EN`` cleared, and the far end then drops what it received.

Receiving
~~~~~~~~~

The deframer takes the lowest-numbered free receive slot at the first byte of a frame and writes the
payload there as it arrives, while the header and tag are kept in registers beside the slot. The write
address is bounded by the header's length, so a frame never writes outside its slot.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - State
     - Entered when
     - Left when
   * - ``FREE``
     - Reset, zeroize, ``RELEASE``, or the frame or job was dropped
     - A frame starts
   * - ``STORE``
     - The first byte after a flag arrives and this is the lowest-numbered free slot
     - The frame closes and passes the checks at the closing flag (``QUEUED``), or is dropped
   * - ``QUEUED``
     - Receive job queued
     - The job passes and has decrypted the whole message (``READY``), or the message is dropped
   * - ``READY``
     - Plaintext complete, counted in ``KEX_CNT_RX_ACCEPTED`` with the ``RX_MSG`` alarm
     - It is the oldest ``READY`` slot and there is no read slot (``READ``)
   * - ``READ``
     - It became the read slot
     - ``RELEASE`` (``FREE``)

Messages become ``READY`` in the order their frames closed, and the read slot is always the oldest of
them, so software reads messages in the order they were sent. A receive job hashes the stored
ciphertext, compares the tag, takes the floor step and only then decrypts in place. Software therefore
never sees plaintext of a message that failed its tag, and a message is visible (``KEX_RX_INFO``,
``KEX_RX_SEQ`` and the data) only once it is ``READY``.

``KEX_RX_DATA`` returns the prefetch register, which holds the next word of the read slot, and
starts the prefetch of the word after. The prefetch of word 0 starts when the slot becomes the read
slot. Every read returns the next word, at any APB rate, and the first access after a ``RELEASE``
already finds the next ``READY`` message, if there is one, in ``KEX_RX_INFO``, ``KEX_RX_SEQ`` and
``KEX_RX_DATA``. Reads past the last word of the message (word ``(n - 1) / 4``) return zero without
error and read no RAM. Bytes of the last word beyond the length hold values that are not specified and
must be ignored. A read with no read slot is refused. For example, for a 5-byte message software
reads ``KEX_RX_INFO``, two words from ``KEX_RX_DATA`` and writes 0x00000001 to ``KEX_CMD``.

Every frame with at least one byte between two flags that the deframer sees ends in exactly one of
``KEX_CNT_RX_ACCEPTED`` and the receive drop counters, unless a management reset clears the counters
first.

Receive drops
~~~~~~~~~~~~~

A frame is the bytes between two flags, counted after unstuffing. Two flags in a row are not a frame
and count nothing. The deframer hunts for a flag, counting nothing, after a reset, after ``RX_EN``
sets, after a gap and after every drop that is made before the closing flag. Bytes are unstuffed as in
RFC 1662: 0x7D followed by any byte other than 0x7E gives that byte XOR 0x20. A 0x7E always ends a
frame, also as the second byte of an abort, and opens the next one.

A frame or message is dropped by the first of these rules that it meets and is counted once. Where
two rules meet it in the same cycle, the higher row wins.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Condition
     - Taken at
     - Counter
   * - No receive slot was free at the first byte, whatever else is wrong with the frame
     - Whatever ends the frame
     - ``DROP_OVERRUN``
   * - The frame started while ``ZEROIZE_BUSY`` was set (it takes no slot)
     - Whatever ends the frame
     - ``RX_DROP_KEY``
   * - An abort (0x7D 0x7E) or a gap inside the frame, or ``RX_EN`` cleared during it
     - That abort, gap or clear
     - ``DROP_ABORT``
   * - A receive channel load is installed, or a zeroize accepted, while the frame is in the deframer
     - That cycle
     - ``RX_DROP_KEY``
   * - Length field 0 or above 256
     - Byte 3
     - ``DROP_LEN``
   * - A byte other than a flag after byte ``31 + n``
     - That byte
     - ``DROP_LEN``
   * - The closing flag after 1 to 32 bytes, or after fewer than ``32 + n`` bytes
     - The closing flag
     - ``DROP_LEN``
   * - Bad FCS
     - The closing flag
     - ``DROP_FCS``
   * - No receive key has been installed since the last reset or zeroize
     - The closing flag
     - ``RX_DROP_KEY``
   * - Sequence number at most the larger of the floor and the queued or running receive jobs' numbers
     - The closing flag
     - ``DROP_REPLAY``
   * - The queued job is dropped by a receive channel load or a zeroize
     - The install or the zeroize
     - ``RX_DROP_KEY``
   * - The job reads an uncorrectable word
     - That read
     - ``RX_DROP_ECC``
   * - Tag mismatch
     - The tag compare
     - ``DROP_TAG``
   * - Sequence number not above the floor at the floor step
     - The tag compare
     - ``DROP_REPLAY``

The counters are the ``KEX_CNT_`` registers of the same names, and each count sets the alarm bit of
the register map. A frame dropped before its closing flag is discarded up to the next flag. A dropped
frame or job frees its slot. An uncorrectable word met during the decrypt, after the floor step,
still drops the message, and the floor keeps the message's number.

Engine and jobs
~~~~~~~~~~~~~~~

The engine runs one job at a time for both directions, in the order the jobs were requested. There are
three kinds: a transmit job (read the slot, encrypt it in place, compute the tag), a receive job (hash
the ciphertext, compare the tag, take the floor step, decrypt in place) and a hash-key job that
computes ``H`` for a newly loaded key. The queue holds every job that can be waiting (four of each
direction and one hash-key job per direction), so no request is ever refused for want of space.

A job of 256 bytes takes at most 1,000 ``pclk`` cycles when no other user takes the slot RAM port of
its direction. The engine uses the port only in cycles that no other user takes, so APB traffic and
the framer or deframer can stretch a job. With both at their highest rates on the same port, a
256-byte job takes at most 2,000 cycles. A started job ends early only when it reads an uncorrectable
word or meets a zeroize, and it then writes nothing more.

Rates and the slot RAM port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel needs ``pclk`` at 25 MHz or more. A frame lasts 1.168 us, and the channel moves four bytes
a frame each way, about 27.4 Mbit/s before framing.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - ``pclk`` 25 MHz
     - ``pclk`` 100 MHz
   * - One frame, ``pclk`` cycles
     - 29.2
     - 116.8
   * - 256-byte message on the wire, 73 to 145 frames, ``pclk`` cycles
     - 2,132 to 4,234
     - 8,526 to 16,936
   * - 1-byte message on the wire, 9 to 17 frames, ``pclk`` cycles
     - 263 to 496
     - 1,051 to 1,986
   * - 256-byte job with the port otherwise idle, ``pclk`` cycles
     - at most 1,000
     - at most 1,000

A 256-byte message takes longer on the wire than a job of each direction together, so at the bound the
engine keeps up with both directions at full load. Each direction has one slot RAM with one port, and
four bytes move per access. The users of a port and their worst-case shares are:

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Priority
     - User
     - Most port cycles taken
   * - 1
     - Framer (transmit) or deframer (receive)
     - One a frame, so one in 29.2 cycles at 25 MHz
   * - 2
     - APB, ``KEX_TX_DATA`` writes on transmit, ``KEX_RX_DATA`` prefetch on receive
     - One in two cycles, since an APB transfer takes at least two
   * - 3
     - Engine
     - Every cycle the others leave
   * - Alone
     - Zeroize overwrite
     - Every cycle while it runs, and the others are stopped

The framer and deframer never wait for the port, so the line is never starved by software or the
engine. APB accesses keep zero wait states, since a write and the prefetch may be served a cycle late
without being seen. A ``KEX_SEND`` in the access after the last ``KEX_TX_DATA``
write sends that word.

Channel key loads
~~~~~~~~~~~~~~~~~

A channel key is staged in ``KEY0`` to ``KEY7`` like a traffic key and moved by ``CMD`` with
``KEY_LOAD`` and ``KEY_CHAN`` set, ``KEY_DIR`` naming the direction and ``LOAD_CTR`` giving the
transmit sequence number or the receive floor. The load acts in ``pclk`` in the cycle in which it is
accepted, clears the staging and ``LOAD_CTR`` there, and leaves the traffic key slots alone. Its
refusals are in the register map's section on commands. A key can be used only after its hash key
``H`` is computed, which is a job of the engine queued with the others.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Load
     - What happens
   * - Transmit
     - In the cycle of the load the key is installed, ``KEX_TX_SEQ`` takes ``LOAD_CTR``,
       ``TX_KEY_VALID`` clears and ``TX_KEY_BUSY`` sets. The hash-key job is queued behind the jobs
       already waiting. At its end ``TX_KEY_VALID`` sets and ``TX_KEY_BUSY`` clears. Sends are refused
       in between
   * - Receive
     - ``RX_KEY_BUSY`` sets at once and the load waits until the engine is between jobs, so a running
       job completes under the old key and the old floor. Then, in one cycle, every queued receive job
       and the frame in the deframer are dropped and counted in ``KEX_CNT_RX_DROP_KEY``, the key is
       installed, ``KEX_RX_FLOOR`` takes ``LOAD_CTR`` and ``RX_KEY_VALID`` clears. The hash-key job
       runs next, ahead of any queued transmit job, and at its end ``RX_KEY_VALID`` sets and
       ``RX_KEY_BUSY`` clears. Messages already ``READY`` or ``READ`` are kept. Frames that close after
       the install are queued behind the hash-key job and checked under the new key and floor

A further receive load while ``RX_KEY_BUSY`` is set replaces a load that is still waiting, so only the
last key and floor are installed. If the hash-key job has already started, the further load waits for
its end and is installed in the same way, with a second hash-key job. A receive load accepted while
``ZEROIZE_BUSY`` is set waits until the zeroize is done. A transmit load is refused while a transmit
message is committed (``QUEUED``, ``READY`` or ``WIRE``), so it never meets a transmit job.

A receive load installs the floor it carries, even one below the present floor. Because a job that
passes between the load and the install still raises the floor, and the install then writes the older
value back, a reload of the key already held must be made with the channel quiet: software clears
``RX_EN``, waits until no receive slot is ``QUEUED`` and ``ENGINE_BUSY`` is clear, reads
``KEX_RX_FLOOR`` and gives that value with the load. Otherwise a copy of a message that passed in
that window would pass again.

For example, to start both directions with the first message numbered 1, software stages the transmit
key, writes 1 to ``LOAD_CTR_LO`` and 0 to ``LOAD_CTR_HI`` and writes 0x00000804 to ``CMD``, then
stages the receive key, writes 0 to both halves of ``LOAD_CTR`` and writes 0x00000904 to ``CMD``, and
waits for ``TX_KEY_VALID`` and ``RX_KEY_VALID``.

Zeroize
~~~~~~~

A channel zeroize is started by ``CMD`` ``ZEROIZE``, when that command is accepted, or by ``KEX_CMD``
``ZEROIZE``, which is never refused. In the cycle in which it is accepted:

- the framer, deframer and engine stop, and none of them writes anything more
- both channel keys and hash keys, the engine's round key, state, counter block, GHASH operand,
  accumulator and tag registers, ``KEX_TX_SEQ`` and ``KEX_RX_FLOOR`` are cleared, and
  ``TX_KEY_VALID``, ``RX_KEY_VALID``, ``TX_KEY_BUSY`` and ``RX_KEY_BUSY`` clear
- a receive load still waiting, the job queue and every pending channel injection are dropped
- every slot turns ``FREE`` and ``ZEROIZE_BUSY`` sets

The messages in the slots are counted as follows. A transmit message in ``QUEUED``, ``READY`` or
``WIRE`` counts in ``KEX_CNT_TX_LOST``, and the one on the wire is ended on the line by an abort. Each
receive message in ``QUEUED`` and the frame in the deframer count in ``KEX_CNT_RX_DROP_KEY``. Messages
in ``READY`` or ``READ`` were already counted as accepted and are discarded without a count.

Every row of both slot RAMs is then overwritten with zero data and valid check bits, and
``ZEROIZE_BUSY`` clears at most 300 cycles after the zeroize was accepted. Slot 0 becomes the fill slot
in the cycle after. While ``ZEROIZE_BUSY`` is set there is no fill slot or read slot, the framer sends
flags after the abort, and a frame that starts is dropped at its end. A further zeroize while
``ZEROIZE_BUSY`` is set starts the overwrite again. ``KEX_CTRL``, ``KEX_TX_ID``, ``KEX_RX_ID``,
``KEX_IRQ_EN``, the alarms and the counters are kept. A zeroize clears the receive key, so until the
next receive load every frame that passes its length and FCS is dropped as a key drop.

Memory errors and injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slot RAM row holds four bytes as two (22,16) SECDED words, bytes 0 and 1 in the high word. Every read
is checked. A single error is corrected and counted in ``KEX_CNT_ECC_CORR``, and a double error counts
in ``KEX_CNT_ECC_UNCORR``, once per read, whoever reads. A transmit job reads each word of its message
once and writes it back, the framer reads each word once, a receive job reads each word twice (hash,
then decrypt) and writes it back, and the prefetch reads each word once. Words beyond the message's
last word are never read. A double error is never passed on as good data:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reader
     - Outcome of an uncorrectable word
   * - Transmit job
     - The job ends, the message is dropped and counted in ``KEX_CNT_TX_DROP_ECC``, and the slot is
       freed. Its sequence number is not reused
   * - Framer
     - The framer sends an abort in place of that word's bytes, counts ``KEX_CNT_TX_DROP_ECC`` and
       frees the slot. The next message may start right after the abort's 0x7E
   * - Receive job
     - The job ends and the message is dropped and counted in ``KEX_CNT_RX_DROP_ECC``
   * - Prefetch
     - ``KEX_STATUS.RX_DAMAGED`` sets, at the latest when software reads that word, and stays set until
       the ``RELEASE``. The word returned is not specified, and software discards the message

The ``INJECT`` bits ``KEX_TX_ECC_SINGLE`` and ``KEX_RX_ECC_SINGLE`` invert data bit 0 of the high
SECDED word (bit 0 of byte 1) in the next word written into that direction's RAM after the cycle in
which the ``INJECT`` write was accepted, by any writer (``KEX_TX_DATA``, the deframer or an engine
write-back). The ``_DOUBLE`` bits invert data bits 0 and 1 there. Both bits of one direction written
together act as a double error, and a bit written again before its word is written gives one error.
An injection waits as long as it takes, and a zeroize or a management reset drops it.

For example, ``KEX_TX_ECC_SINGLE`` followed by a fill puts the error in the first ``KEX_TX_DATA`` word.
The transmit job reads it corrected (one ``ECC_CORR``) and writes back clean ciphertext, and the
message arrives. ``KEX_TX_ECC_DOUBLE`` written while a message's transmit job is queued, with no data
port write before the job starts, lands in the job's write-back of word 0. The framer then sends the
header and an abort, counts one ``TX_DROP_ECC`` and one ``ECC_UNCORR``, and the far end counts one
``DROP_ABORT``.

Transmit underrun
~~~~~~~~~~~~~~~~~

The datapath side keeps a buffer of two words, which the channel unit keeps full through the
crossing. When the buffer is empty at word 306 of a frame while ``TX_EN`` is set, the datapath side
sends four flags in that frame. It raises the underrun event, counted in ``KEX_CNT_UNDERRUN``, only
when it has delivered at least one word since ``TX_EN`` set or since the crossing came back, so the
frames that pass while the first words arrive are not counted. With ``pclk`` at or above its bound an
underrun does not happen in steady traffic. The framer does not see an underrun, so a message cut by
four flags is counted as sent, and the far end drops it by its length or FCS rules.

Enables and the line side
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Outcome
   * - ``TX_EN`` cleared
     - The message in ``WIRE`` counts in ``KEX_CNT_TX_LOST`` and its slot is freed. The framer stops,
       and the datapath side passes the client's bytes from the next frame in which it sees the
       enable clear. Messages ``QUEUED`` or ``READY`` wait, and their jobs still run
   * - ``TX_EN`` set
     - The datapath side sends flags until the first words arrive. If a message was cut by ``TX_EN``
       cleared or by the crossing going down, the first word starts with an abort (0x7D 0x7E)
   * - ``RX_EN`` cleared
     - The frame in the deframer counts in ``KEX_CNT_DROP_ABORT`` (or ``DROP_OVERRUN``, see the drop
       rules) and its slot is freed. Queued receive jobs run on, and ``READY`` messages stay readable
   * - ``RX_EN`` set
     - The deframer hunts for a flag
   * - Crossing down (``KEX_STATUS.LINE_READY`` clear)
     - On transmit the same as ``TX_EN`` cleared, and words given to the crossing are lost. On
       receive a gap
   * - Crossing back
     - The framer resumes. The first word it gives starts with an abort if a message was cut

While the crossing is down, a datapath side with its copy of ``TX_EN`` set sends flags in the GCC
bytes, never a partial message.

Channel resets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Item
     - Datapath reset (``rst_n``) alone
     - Management reset (``presetn``) alone
   * - Channel registers, keys, ``KEX_TX_SEQ``, ``KEX_RX_FLOOR``
     - Kept
     - Cleared to their reset values, keys included
   * - Slots and messages
     - Kept. Only the frame on the line in each direction is lost, as below
     - Every slot ``FREE`` and every message lost without a count. The RAM contents stay but are never
       read, since a slot is read only after it has been written again
   * - Transmit message in ``WIRE``
     - The crossing goes down, so it counts in ``KEX_CNT_TX_LOST`` and its slot is freed. The first
       word after the crossing is back starts with an abort, and queued messages follow
     - Lost. The datapath side sends flags until the crossing is back, and then passes the client's
       bytes, since ``TX_EN`` reads 0
   * - Frame in the deframer
     - Ended by a gap and counted in ``KEX_CNT_DROP_ABORT``
     - Lost
   * - Jobs
     - Run on
     - Dropped
   * - Counters, their snapshot bank, ``KEX_ALARM``
     - Kept. An underrun is not counted for the frames before the first word after the reset
     - Cleared, and ``irq`` from the channel goes low

The APB rules after the release of ``presetn`` are those of the register map, and the first access
that is served sees the reset values. No channel word crosses while the datapath is in reset or held
after it, and ``KEX_STATUS.LINE_READY`` reads clear until the crossing is back.

Requests that meet
~~~~~~~~~~~~~~~~~~

APB makes one access at a time, so two register accesses never meet (a ``KEX_SEND`` and a
``RELEASE``, for example, always come in two cycles in the order written). The other meetings and their
outcomes are these. Where an outcome is given for one cycle, an event one cycle apart takes the order
of the cycles.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests in one cycle
     - Outcome
   * - ``KEX_SEND`` accepted and a transmit slot freed (sent, dropped or lost)
     - The send commits the fill slot, and the new fill slot is the lowest-numbered free slot after
       both, the slot just freed included. For example, with slot 0 in ``WIRE``, 1 the fill slot and 2
       and 3 ``QUEUED``, a send and the closing flag of slot 0 in one cycle make slot 0 the fill slot
   * - ``RELEASE`` accepted and a receive job passing
     - The released slot turns ``FREE``, and the read slot becomes the oldest ``READY`` message, the one
       that turned ``READY`` in that cycle included
   * - ``RELEASE`` accepted and the first byte of a frame with no other free slot
     - The deframer sees the slots as they stood before the cycle, so the frame is an overrun. A frame
       that starts in a later cycle gets the released slot
   * - ``KEX_TX_DATA`` write and the framer, or the ``KEX_RX_DATA`` prefetch and the deframer, on one
       port
     - The framer or deframer is served first and the APB side in the next free cycle. Neither is lost
       and the APB access keeps zero wait states. ``KEX_TX_DATA`` and the deframer use different ports
       and never meet
   * - APB and the engine on one port
     - APB first. The engine waits, and its job takes longer (see `Engine and jobs`_)
   * - A closing flag and a job ending that changes the queued sequence numbers
     - The early filter uses the jobs as they stood before the cycle, so a job that ends in that cycle
       still counts in the maximum. A floor step in that cycle does not change the result, because the
       stepping job's number is in the maximum already
   * - Receive channel load and a running job
     - The load waits for the job's end, so the job completes under the old key and floor
   * - Transmit channel load and any job
     - The key and ``KEX_TX_SEQ`` are installed at once. No transmit job can be waiting, and a running
       receive or hash-key job is not affected
   * - Receive key install and a closing flag
     - The closing frame is the frame in the deframer, so it is dropped as a key drop
   * - Zeroize and anything else
     - The zeroize wins. A job that ends, a floor step, a closing flag and a key install of that cycle
       are discarded, and their messages are counted as the zeroize rules give. Only a word taken by the
       crossing in that cycle counts as taken, so a message whose closing flag it holds is sent
   * - A channel injection and a RAM write of that direction in the cycle of the ``INJECT`` write
     - The write of that cycle is clean, and the error goes into the next word written
   * - A channel event and a snapshot accepted in ``pclk``
     - The bank gets the count before the event, and the event counts in the live counter (after the
       restart with ``SNAPSHOT_CLEAR``)
   * - The two snapshot sources
     - The channel counters are copied when ``CMD`` is accepted in ``pclk``, and the datapath counters
       when the command arrives in ``clk``, a few ``pclk`` cycles later. The two parts of the bank are
       therefore not from the same instant, and software should not compare them cycle for cycle
   * - ``KEX_ALARM`` write of 1 and the event of that bit
     - The bit stays set
   * - ``KEX_TX_ID`` or ``KEX_RX_ID`` written while jobs wait
     - A job takes the identifier when it starts, so jobs that start after the write use the new value.
       Which jobs those are depends on the queue, so software changes an identifier only while its
       direction's slots are idle

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Path
     - Limit
     - Measured from, to
   * - Receive
     - 400 cycles
     - First lane word of a row on ``line_rx`` to the first client word of that row, zero skew, gapped
       line
   * - Transmit
     - 120 cycles
     - First client word of a row to the first lane word of that row on ``line_tx``

The TCM stages add two cycles to each direction, whatever the levels' modes, and the limits stand.

Resets
------

Each reset must be held asserted for at least four ``pclk`` cycles (40 ns). The crossings between the
two domains are proved correct for resets of that length, and a shorter pulse can lose or repeat one
event or command in flight across the boundary. A reset of one domain alone clears that domain's state
only. A word handed across the boundary (a command, a key, a configuration set or a channel word)
belongs to the domain that reads it, so a reset of the sending domain never changes it while it can
still be taken. The next word is offered only after the acknowledge of the last one has been seen low,
so an acknowledge always answers the word that is waiting. A word is offered one cycle of the sending
clock after it was taken, and only if the sending domain was not reset in that cycle. A sending reset
that catches the edge on which a word is taken therefore drops the word rather than offering it half
cleared. A datapath reset clears both directions,
the key slots, round keys, hash keys, counters and the live status, so keys never outlive the state that
guards their counters. The transmit counters and receive floors then read zero until a key is loaded
with its values. While ``rst_n`` is asserted both line and client outputs hold ``valid`` low and the
inputs are ignored. A management reset clears the registers, sticky alarms and the interrupt, and the
APB ignores requests while ``presetn`` is asserted. Handshakes in flight across the boundary complete
or abort as the register map states.

What each reset does to the TCM levels, the delay measurements and the trail trace tables is given in
`Resets of levels and tables`_. A datapath reset alone leaves the configuration registers as software
wrote them, but the datapath's
own copy returns to the reset values. To avoid building or checking a frame on values that software
never wrote, the datapath stays held as in reset after ``rst_n`` is released until the configuration
has been handed over again. During the hold both outputs keep ``valid`` low and both inputs are
ignored. The handoff is taken on the ``pclk`` edge after ``DP_READY`` sets, offered to the datapath
on the next ``pclk`` edge and lands on the third ``clk`` edge after that. The first words taken in the
cycle it lands already run on the handed-over set. Counting ``pclk`` edges from the release of
``rst_n``, ``DP_READY`` sets on edge 3 or 4 and the hold ends before edge 6 or 7. ``make test-mgt``
measured holds of 22 to 26 ``clk`` cycles from the release of ``rst_n``. Everything this specification counts from reset (the first client ``sof``, frame 0 on
the line, the first frames of the defect and BIP rules) counts from the end of the hold.

An APB access that completes during the hold sees the registers as software wrote them and
``CFG_BUSY`` set. One that completes on or before the edge on which ``DP_READY`` sets also sees
``DP_READY`` clear, with commands and counter reads refused and the datapath fields of ``STATUS``
reading zero. The access that
completes on the next edge, while the datapath is still held, sees ``DP_READY`` set and is served as
usual, so a command written then is accepted and carried out. A configuration write during the hold
causes one more handoff, as at any other time. ``CFG_BUSY`` clears about eight ``pclk`` cycles after
the handoff is taken.

When ``presetn`` is released after ``rst_n``, the hold lasts until the first handoff after the
management reset, which carries the register reset values. Counting from the release of ``presetn``,
it ends before edge 7 (28 and 29 ``clk`` cycles in ``make test-mgt``). A management reset alone starts no
hold, and the datapath keeps running on the values it has.

Registers
---------

.. include:: registers.rst
