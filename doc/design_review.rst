Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete cases
through it. A second reading of the plan against the requirements added the cases marked R2. The move of the
RAM wrapper from register-file macros to one-port macros was reviewed the same way, which added DR-12
to DR-15, and so was the plan for tandem connection monitoring and trail trace, which added DR-16 to
DR-20. That review also moved the PM&TCM byte to row 2, column 3, where G.709 places it. The plan had
column 4, the TCM ACT byte, and two blocks back to back would have agreed on the wrong byte, so the
model and the specification take the position from the standard. A code
review of the landed RTL, its known issues and the proofs and tests written after it added the cases
marked C. Each row gives the failing case, its severity, the fix taken into the design and the test or
run that covers it.


.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A key switch from slot 0 to slot 1 read as a counter jump, so the first SMF under the new key was
       decrypted with the old one and failed
     - High
     - The prediction constrains only the counter. A header with the predicted counter is followed at
       once with the ready slot it names
     - ``test-tb-rotation``, ``test-sec-switch``
   * - DR-2
     - The lane marker written before the FEC made codeword 5 of row 1 fail on 239 of 240 frames of a
       clean line
     - Medium
     - The FEC sees OA2. The marker is written after encoding and scrambling and OA2 is restored before
       framing and decoding
     - ``test-tb-clean``, ``test-tb-full-valid``
   * - DR-3
     - Stale lane locks refused fresh FAS after a cut, stretching lane lock to 40-80 frames
     - High
     - A fresher FAS always wins, a lock after a miss is provisional, and hunters keep their latest
       candidate
     - ``test-lrx`` (cut runs), ``test-tb-recovery-low``, ``test-tb-recovery-high``
   * - DR-4
     - The recovery budget left out the header wait and pipeline delay and reached 60.4 frames, 76 with
       an errored header
     - Medium
     - Two header copies in frames 14 and 15. The budget is 58.4 of 64 frames
     - ``test-tb-recovery-low`` and ``-high`` (worst 56.5 frames of 64)
   * - DR-5
     - Twelve GHASH accumulators left no cycle for the accumulator register, so blocks 1 and 13 met
       in the loop and every tag was wrong
     - Medium
     - Fifteen accumulators for the five-cycle loop, with matching powers of H
     - ``test-aes``
   * - DR-6
     - The deskew buffers fell below the macro threshold and would have become 56,000 flops
     - Low
     - Each lane buffer sits in macros behind the RAM wrapper, since the RAM change two one-port macros
       per lane (DR-12 to DR-14)
     - ``test-ram-lrx``, ``make synth`` (40 deskew macros, outside CI)
   * - DR-7
     - A client MFAS jump backward reused counter blocks, and an early ``sof`` cut the line frame short
     - High
     - The transmit grid is a flywheel. A break ends the SMF, sends ODU-AIS to the next SMF start and
       the next SMF takes a fresh counter
     - ``test-frm-txg``, ``test-sec-break``, ``test-tb-mfas-jump``, ``test-tb-sof``
   * - DR-8
     - A forged header with counter 2^63 accepted in Hunt raised the floor and locked the link out
     - High
     - The floor moves only on a pass, and a header must exceed the floor and the counter awaiting a
       verdict
     - ``test-sec-forge_hunt``, ``test-sec-forge_sync``, ``test-sec-forge_switch``
   * - DR-9
     - A stale key in the signalled receive slot failed every tag, and the slot could not be reloaded
     - High
     - A receive load is never refused, and consecutive mismatches return the machine to Hunt
     - ``test-sec-stale_slot``
   * - DR-10
     - After zeroize the transmitter sent payload under cleared round keys (in effect cleartext), and a
       reload of the same key forgot the replay floor
     - High
     - ODU-LCK while the active slot is not ready. The floor is readable by snapshot and loaded with the
       key
     - ``test-tb-zeroize``, ``test-tb-dreset``, ``test-sec-zeroize``, ``test-sec-reload``
   * - DR-11
     - One uncorrectable codeword over the MFAS byte broke an SMF
     - Medium
     - The SMF position comes from the multiframe flywheel
     - ``test-tb-mfas-codeword``, ``test-frm-rx``
   * - DR-12
     - At the skew limit the earliest lane writes address P in the cycle that the common read reads P.
       With the read winning its bank and the write waiting, a bypass that included writes of the same
       cycle returned the new word, so that lane read wrong in every word at a legal skew
     - Medium
     - A read and a write of one address in the same cycle return the old word. The bypass compares
       only writes buffered in earlier cycles, and the wrapper checker asserts that a read returns the
       last word written in an earlier cycle
     - ``test-ram``, ``formal-ram``, ``test-lrx`` (limit runs at every-cycle valid and the OTU4 rate),
       ``test-lrx-macro``, ``test-tb-skew``, ``test-tb-skew-full-valid``, ``test-ram-skew``,
       ``test-ram-skew-full-valid``
   * - DR-13
     - On a line valid on every cycle a write left waiting across a slip has no free bank cycle to drain
       in, so repeated one-word slips on one lane overflowed the write buffer and a dropped write read
       back as good data
     - Medium
     - The wrapper never drops a write silently and reports an overflow. The lane receiver realigns on a
       second slip of one lane with no idle line cycle since its first, counts it as a skew error, and
       treats an overflow the same way
     - ``test-ram``, ``test-ram-occupancy``, ``formal-ram``, ``test-lrx`` (``slips``, ``slipsidle``,
       ``overflow``), ``test-tb-slip-series``, ``test-tb-slip-series-full-valid``
   * - DR-14
     - The one-port macros raise the count to 40 for the deskew and 26 for the row buffer, and the only
       clean trial layout was of a unit whose buffer moves to flops
     - Low
     - ``kd_lrx`` and ``kd_fdec`` were laid out with their real macro counts before the wrapper logic
       was written, at the smallest halo that routes clean, and again on the final RTL
     - ``make pnr`` (``pnr/README.rst``)
   * - DR-15
     - With two pipeline stages per AES round (about 30) words would leave the 16-entry keystream delay
       buffers before their keystream, because the controllers took their delay from a second copy of
       the AES latency
     - Low
     - Both controllers take the AES pipeline depth, and each buffer holds that depth less one, rounded
       up to a power of two (16 now, 32 at 30 stages). Elaboration stops above 32 entries or when the
       two latency constants differ
     - ``test-sec-dly``, ``test-sec-dly-30``, ``test-sec-dly-33``, ``test-sec-dly-elab``
   * - DR-16
     - A short lane cut during a delay measurement: no lane misses three FAS, LOF is far off and OOF
       takes five errored FAS, so the first frames of fill were read as TCM values. A fill whose DMti
       bit matched the awaited value ended the measurement with a false figure after three frames,
       the same frames could raise LTC, OCI or LCK and send BDI, and a far end in loopback returned
       the fill's bit to a clean near end
     - High
     - TCM values are taken only from qualified frames: words 0, 102 and 204 in frame, in multiframe
       and lane-aligned, confirmed by a correct FAS in that frame and the next. An unqualified frame
       freezes persistence, accepted values and the looped-back bit, and fails a running measurement
     - ``test-tb-tcm-dm-cut``, ``test-tb-tcm-dm``, ``test-tcm`` (unqualified frames)
   * - DR-17
     - With 100 frames of line delay each way, a far end that looped back only the accepted bit and
       a near end that stopped on acceptance each added the persistence, so the figure came out about
       four frames long, and two frames long against a standard far end
     - Medium
     - Loopback sends the raw bit of each qualified frame. The count stops at the first received frame
       with the new value and is reported once three frames confirm it. The specification gives the
       count as a formula of port events with the block's pipeline offsets (24 and 20 cycles)
     - ``test-tb-tcm-dm`` (0, 1 and 100 frames each way), ``test-tcm``
   * - DR-18
     - Trail trace tables in RAM lie outside the reset rules. Read as cleared after a datapath reset,
       they sent an all-zero trace that the far end compared with its expected one, declared TIM and,
       with actions on, squelched its client. Read as kept, they sent whatever the RAM held at
       power-up and gave back traces that were never received
     - Medium
     - Every table has valid bits in reset flops. A transmit table that is not valid sends zero bytes,
       an expected table that is not valid gives no TIM, an all-zero received trace gives no TIM, and
       the cleared valid bits ask software to reload. A management reset alone leaves the tables as
       they are
     - ``test-tb-tti-reset``, ``test-tti``
   * - DR-19
     - The trail trace RAM had no SECDED, so one upset bit in a transmit SAPI changed the trace for
       good and the far end squelched its client while the near end saw nothing. The macro has no
       write mask, and the two-port wrapper's write buffer assumed accesses in step, which a sequencer
       does not make
     - Medium
     - Three bytes and six check bits per word, a one-port form of the wrapper with one access a
       cycle, pointer swaps instead of copies, and single and double errors injected into the word of
       the next window write. A double error sends the word's bytes as zero and is counted
     - ``test-tb-tti-ecc``, ``test-tti``
   * - DR-20
     - The transmit bytes of a frame were fetched for the MFAS after the previous one, so after a
       client MFAS jump from 7 to 32 the frame with MFAS 32 carried byte 8 of every trace and the far
       end's acceptance restarted
     - Low
     - The bytes are fetched by the MFAS that the frame generator takes at word 0, with the seven
       fetches first in the sequencer, and reach the TCM stage before that word does
     - ``test-tb-tti-mfas-jump``, ``test-tti``
   * - R2-1
     - Zeroize in mid-traffic let blocks with partly cleared round keys leave as ciphertext, which gives
       away the first two round keys and so the key
     - High
     - Every word in the transmit pipeline at a zeroize leaves as ODU-LCK, and keystream and tag in
       flight are discarded
     - ``test-aes``, ``test-sec-zeroize``, ``test-tb-zeroize``
   * - R2-2
     - One transmit counter shared by both slots either broke the hitless switch or repeated keystream
       under the old key
     - High
     - A running transmit counter per slot, and receive counters compared only within a slot
     - ``test-sec-switch``, ``test-tb-rotation``
   * - R2-3
     - Loading the standby receive slot returned the machine to Hunt and failed the SMF in progress
     - High
     - Only a load of the slot in use or announced returns the machine to Hunt
     - ``test-sec-rxload``, ``test-sec-rxload_phase``, ``test-tb-rotation``
   * - R2-4
     - At a line BER of 1e-4 an exact lane FAS check drops some lane's lock about every 18 s
     - Medium
     - At the expected position the FAS counts as present with up to four wrong bits in 40
     - ``test-lrx`` (fas4 and fas5 runs)
   * - R2-5
     - A mismatch limit reached in frame 1 dropped an SMF that was already decrypting correctly, and
       recovery took 70.4 frames
     - Medium
     - The SMF in progress finishes and gets its verdict, and a pass returns the machine to Sync
     - ``test-tb-recovery-low`` and ``-high`` (one-lane cuts)
   * - R2-6
     - Two events a cycle apart cancelled in a toggle synchronizer, so the alarm was lost
     - Medium
     - Events cross through a four-phase handshake with a pending flag that merges later events
     - ``test-mgt``, ``make formal`` (event synchronizer)
   * - C-1
     - The security controllers held each word for the keystream in about 6,700 flops a direction, with
       no SECDED, so a memory upset passed silently
     - Medium
     - A 16 x 438 circular buffer behind the RAM wrapper with SECDED in each direction, latency
       unchanged. A double error sends the word as ODU-LCK with no valid tag on transmit, and fails its
       SMF on receive with the word's ODU bytes set to ones. Both are counted and raise sticky alarms
     - ``test-sec-ecc_single``, ``-ecc_tx``, ``-ecc_rx``, ``-ecc_both``, ``-ecc_sideband`` and their
       ``test-sec-real-`` twins, ``test-ram-sec``, ``test-mgt``, ``test-tb-sec-ecc``, ``test-tb-campaign``
   * - C-2
     - After a datapath reset alone the first frames ran on the reset configuration for about seven
       ``pclk`` cycles, until the configuration was handed over again
     - Medium
     - The datapath is held as in reset, inputs ignored and no ``valid`` out, until the first
       configuration after the reset has landed in ``clk`` (22 to 26 ``clk`` cycles)
     - ``test-mgt``, ``test-tb-dreset``, ``test-tb-dreset-config``
   * - C-3
     - While all lanes rode a cut on the flywheel, words of provisional lanes left the lane receiver
       flagged aligned and only framing caught them
     - Medium
     - Each deskew entry carries a feed mark under its SECDED code, and a word leaves aligned only when
       every lane feeds. A provisional lane stops feeding 64 lane words after its miss while the line
       looks cut
     - ``test-lrx`` (``prov``, ``cutkeep``), ``kd_lrx_sva``
   * - C-4
     - A firm lane that had not yet missed its FAS after a cut could join an alignment on its old lock
     - Medium
     - Two counted lane FAS misses in a row mark a cut. Every older lock turns provisional and pending
       candidates are dropped
     - ``test-lrx`` (``jump``, ``cutjoin``), ``kd_lrx_sva``
   * - C-5
     - The read pointer ran one lane word behind the most delayed lane, so a backward slip of one word
       forced a group realignment and a forward slip blanked every lane for up to 122 words
     - Medium
     - The read side runs two lane words behind the most delayed lane and the group refill hold is gone,
       so a one-word slip either way is absorbed by that lane's relock. 120 words of skew are still
       absorbed and 121 is the error case
     - ``test-lrx`` (``slipback``, ``slipfwd``), ``test-tb-skew``, ``test-tb-lane-slip``
   * - C-6
     - The skew error pulsed again on each fresh FAS while the skew stayed beyond the limit
     - Low
     - One skew error per excursion, rearmed when lane alignment is next declared
     - ``test-lrx`` (``excursion``), ``test-tb-skew``, ``test-tb-skew-excursion``
   * - C-7
     - A deskew error inserted while the lanes were not aligned was never counted
     - Low
     - An insertion waits for lane alignment and is given again if alignment ends before it is counted
     - ``test-lrx`` (``eccwait``), ``test-tb-campaign``
   * - C-8
     - A flywheel realignment marking word 407 of frame 15 right after word 401 let the receiver decrypt
       the next SMF from a plan made before the loss cleared its header copies. Its GHASH started two
       cycles after the last end, lost its first blocks, and a correct SMF failed as a mismatch
     - Medium
     - No decryption at an SMF start while the association is in Loss. The GHASH unit's own need of 7
       cycles between an end and the next start is specified and asserted
     - ``test-sec-real-realign_end``, ``test-sec-real-short_gap``, ``make formal`` (``sec_assoc``,
       ``ghs``), ``kd_ghs_sva``
   * - C-9
     - After a datapath reset with every lane cut and ``LOF_SET`` 15, LOF came after 13.1 frames, because
       the framer followed the start-of-frame flag of the unaligned lane receiver and counted its own
       frame 0
     - Medium
     - The grid follows only lane-aligned frame starts, and frame 0 after a reset is the frame that
       declares OOF and OOM
     - ``test-frm-rx``, ``test-tb-dreset-config``
   * - C-10
     - A key slot loaded again while ready read ready for one ``clk`` cycle with the GHASH table of its
       old key, and the direction's key busy flag dropped for one cycle in the middle of a load
     - Medium
     - A slot turns ready from the registered hash key valid, a cycle after its hash key leaves, and
       busy holds until the hash key leaves. The register map gives the load timing and what a further
       load does
     - ``test-sec-real-overlap_idle``, ``-overlap_traffic``, ``-overlap_switch``, ``test-tb-rotation``
       (``kd_otne_sva`` ready checks), ``test-aes`` (``kd_aes_sva``)
   * - C-11
     - After a management reset ``STATUS`` read ``CMD_BUSY`` and ``CFG_BUSY`` set on ``pclk`` edges 3
       and 4, where the register map gave the reset value
     - Low
     - The register map now says so, because the block cannot tell its own reset from a command or
       handoff still in flight until it sees both acknowledges low
     - ``test-tb-regs``, ``test-tb-regs-presetn-status``
   * - C-12
     - The register map did not say what the transmit counters and receive floors hold after a zeroize
     - Low
     - They are kept, and a later key load sets them from ``LOAD_CTR``. The register map says so
     - ``test-sec-real-overlap_idle``
   * - C-13
     - The cover point for a codeword corrected at the eight-symbol limit watched one output word's
       count, which never reaches eight, so no run could hit it
     - Low
     - The point watches the decoder's decision on each codeword
     - ``test-fdec-limit``, ``make coverage``
   * - C-14
     - A zeroize between frames 0 and 1 of an SMF drops the rest of the previous tag, as required, but
       the top-level line monitor expected the whole tag
     - Low
     - The monitor accepts a frame whose tag bytes are all zero after a zeroize (testbench only)
     - ``test-tb-zeroize``, ``make coverage``
   * - C-15
     - Each direction made one GHASH power table at a time, slot 0 first, so reloading slot 0 more
       often than every 780 ``clk`` cycles kept slot 1 from ever reading ready
     - Medium
     - The power tables take turns when both slots wait, so a slot waits for at most one table of the
       other. A slot reads ready at most 1,650 ``clk`` cycles after its load (register map), and
       ``kd_ghs_sva`` asserts 1,570 cycles from the hash key
     - ``test-sec-real-table_order``, ``test-tb-key-tables``
   * - C-16
     - ``TX_SLOT_ACTIVE`` turns at the header in frame 14, so a load of the old slot was accepted in
       frames 14 and 15 of its last SMF and frames 0 and 1 of the next, and spoiled that SMF and its tag
     - High
     - The transmit controller reports each slot that still carries a header, words, a GHASH or a tag.
       Management refuses a load of the slot that is not active while its bit is set, STATUS bit 23
       ``TX_SLOT_DRAIN`` shows it, and the bit clears in the cycle after the tag word of frame 1 has left
     - ``test-sec-real-drain_load``, ``test-mgt``, ``test-tb-slot-drain``, ``test-tb-regs``
   * - C-17
     - An uncorrectable sideband on the first word after a break or realignment was rebuilt as the
       position after the word before, so an MFAS jump left a stale MFAS on the line and a receive
       realignment delivered word 407 as word 402 without its break bit
     - Medium
     - Position, alignment and break bits travel in flops beside the buffer, so the word leaves where
       it entered. Only the frame number comes from the previous word, and every byte is flagged bad
     - ``test-sec-ecc_sideband_break``, ``test-sec-ecc_sideband_realign`` (model and real engines),
       ``test-sec-dly``, ``test-tb-dly-break`` (data errors only, see the README)
   * - C-18
     - The lane checker's position functions kept static variables, and lint never read the bound
       checkers
     - Low
     - The functions are automatic, and ``make lint`` runs Verilator and slang with and without the
       checkers. The checkers' own warnings are fixed in the checkers. The one waiver left in them is
       the lane receiver checker's, around the constant file whose position function it needs, as the
       RTL modules wrap their includes
     - ``make lint``
   * - C-19
     - With the failure action on, the client squelch collected the security layer's request over the
       whole frame, so a pass given in mid-frame still squelched the next frame. ODU-AIS ran one frame
       past the frame carrying the pass, and frame 0 after an undecrypted SMF was squelched too
     - Medium
     - The request counts only as it stands at word 0 of each frame. Every other squelch condition is
       still collected over the frame
     - ``test-ohp`` (requests ending in mid-frame), ``test-tb-forgery`` (a changed tag and a replayed
       header, frame by frame against the model)
   * - C-20
     - A forged header taken in Hunt just before a pass moved the machine to Sync with the forged
       counter as the last one used. Every genuine header was then refused as a replay until the
       mismatch limit, so the forgery cost the limit plus one SMFs
     - High
     - A mismatch in Sync of the SMF that still holds the last counter used returns the machine to
       Hunt, so the forgery costs a mismatch and one replay. ``kd_sec_rx_assoc_sva`` asserts it, and
       the association models check that no forged header costs more than two SMFs
     - ``test-sec-forge_pass_3`` to ``_15``, ``test-sec-replay_limit``, ``test-tb-forgery``,
       ``formal-sec_assoc``, ``make model``
   * - C-21
     - The datapath side read the management reset through a synchronizer cleared by both resets, so
       ``presetn`` reached the enables of the command and configuration takes asynchronously. A take
       on that ``clk`` edge could load part of a key or a configuration set. The mirror path let
       ``rst_n`` reach the command refusal and the key staging clear in ``pclk``
     - High
     - Each side reads the other's reset only as data through a synchronizer of its own clock and
       reset. Every word handed across sits in the reset domain of the side that reads it, behind a
       four-phase handshake, and is offered only if the sender's marker is still up one edge after
       the word was taken. ``kd_mgt_rdc_sva`` checks that the indications and the load gates change
       only on their own clock's edges, and ``kd_xfer_hold_sva`` that no word is offered without its
       confirm
     - ``test-mgt-rdc`` (resets placed next to every kind of take), ``test-mgt``,
       ``formal-mgt_cmd``, ``test-tb-preset``, ``test-tb-dreset``
   * - C-22
     - ``RX_STATE`` crossed into ``pclk`` one bit at a time, so the move from Sync to Loss could read 3
       or 0 for a cycle. The delay measurement's status and result crossed the same way and could read
       with two state bits set or a mix of two results
     - Low
     - Coded fields cross on a bus synchronizer that takes a value only when two successive samples
       agree
     - ``test-mgt-cdc`` (synchronizer model with a random extra cycle per bit), ``test-tb-regs``
   * - C-23
     - A grid restart (the first client ``sof`` after a datapath reset) can bring a transmit frame start
       a few cycles after the one before. The trail trace fetch row changed a cycle before its
       sequencer restarted, so the fetch in flight was delivered under the new MFAS with the old
       frame's bytes, or twice, and the checker refused close frame starts outright
     - Medium
     - The sequencer restarts on the edge the row changes, and a one-bit fetch epoch in the read tag
       drops results from before the restart. ``kd_tti_sva`` allows close frame starts only at a
       restart
     - ``test-tti-restart``, ``test-tti-close`` (a close start without a restart is refused),
       ``test-tb-tti-reset``
   * - C-24
     - A counter read was served straight from the snapshot bank's flops in ``clk``, which ``rst_n``
       cleared at once, while ``pclk`` refused bank reads only once ``DP_READY`` had cleared two or
       three edges later. A read that completed as ``rst_n`` asserted could return a mix of the old
       count and zero with ``pslverr`` low
     - Medium
     - The bank has no reset. After a datapath reset it is cleared once ``DP_READY`` is seen low in
       ``clk``, and ``DP_READY`` follows the bank's ready flag, so it sets only after the clear.
       ``kd_mgt_cnt_sva`` asserts that the bank moves only on a clear or a snapshot and is cleared
       only while ``DP_READY`` is seen low, and ``kd_mgt_rdc_sva`` that it holds still around every
       ``pclk`` edge that accepts a bank read
     - ``test-mgt-rdc`` (either reset alone placed next to the edge of a bank read), ``test-mgt``
       (counter reads across a datapath reset alone, and the hold after it)
   * - C-25
     - In the first form of that fix the clear was a gate of two flops that ``rst_n`` clears. Just
       after ``DP_READY`` sets following a management reset alone the ``clk`` copy of ``DP_READY`` is
       still low, so if the two flops clear a little apart as ``rst_n`` asserts, the gate pulses and a
       ``clk`` edge in the pulse clears part of a bank that ``pclk`` may be reading
     - Low
     - The clear is a flop, which ``rst_n`` holds low. This delays ``DP_READY`` by one ``clk`` cycle
     - None in CI. Zero-delay simulation clears both flops at once, so the pulse was shown only with
       the reset of one flop delayed in a copy of the unit

Key-exchange channel
--------------------

The plan for the key-exchange channel was reviewed in the same way, by a reviewer who had no part in
it, against the requirements and the whole plan. The plan was changed as each fix says. The checks
named ``kd_kex_sva`` are the bound checkers of the channel unit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - The far end sends message 7 (1 byte) and message 8 (256 bytes). Message 7 is dropped by its FCS
       and a recorded copy of it closes right after message 8. With the replay check at the closing
       flag and the floor moved when a job passed, both saw floor 6 while message 8's job was queued,
       so 8 and then 7 passed, the floor fell back to 7, and a later copy of 8 passed as well
     - High
     - The floor compare and update are one step at tag pass, and jobs run in the order their frames
       closed. The check at the closing flag is only a filter against the larger of the floor and the
       numbers of the queued jobs
     - ``test-kex-unit-replay`` (copies before and after a later message and while its job is
       queued, and reordered frames), ``test-tb-kex-replay`` (the same copies sent by the far end's
       client with its channel transmit enable off), and the channel's Murphi models (``make model``)
   * - DR-22
     - With one two-byte SECDED word per access, 64 back-to-back data-port writes held the port for 128
       cycles, which at a 25 MHz ``pclk`` is 4.4 frames against a two-word line buffer, so the message
       on the wire underran. A four-byte read could not be served with zero wait states either
     - High
     - Two macros side by side per direction move four bytes an access, reads come from a prefetch
       register, and the port serves the framer or deframer, then APB, then the engine. The space
       gives four slots per direction, and the specification gives each user's share of the port
     - ``test-kex-unit-stream`` (data ports at full APB rate, both directions on a full queue,
       ``pclk`` at 25 MHz, no underrun and no loss), ``test-tb-kex-replay`` (full queues both ways at
       a 25 MHz ``pclk``, no underrun)
   * - DR-23
     - Message A in slot 0 is on the wire and message B in slot 1 is committed. The plan made "the
       other slot" the next fill slot, which is slot 0, so the next message's writes overwrote A while
       it was being sent
     - High
     - Every slot has a state and only a free slot becomes the fill slot. Data-port writes and sends
       with no fill slot are refused with ``pslverr`` and counted, and ``kd_kex_sva`` checks that no
       APB write reaches a slot other than the fill slot
     - ``test-kex-unit-nofill`` (writes and sends with every slot committed or on the wire),
       ``test-kex-unit-fillmeet`` (a send swept over every cycle around a closing flag), the proof
       ``formal-kex_slots``, and every message on the wire compared with the model
   * - DR-24
     - A receive key load arrives while a 256-byte job that passed its tag under the old key is
       decrypting, so its last blocks decrypt under the new key and software reads garbage as good. A
       job whose tag passes just after the load writes its old-key number of 5000 over the loaded floor
       of 0, and the new sender, starting at 1, is refused for 5000 messages
     - High
     - A receive load waits until the engine is between jobs. The running job finishes under the old
       key, every queued receive job and the frame in the deframer are dropped and counted, and then
       the key, floor and hash key are installed, with ``RX_KEY_BUSY`` set until the end
     - ``test-kex-unit-rxkey`` (loads during a decrypt, a tag compare, with jobs queued and in
       mid-frame), ``test-tb-kex-resets`` (key loads in mid-message), the proof ``formal-kex_queue``
   * - DR-25
     - After any job the on-the-fly key register holds round keys 13 and 14, from which the key
       follows, and the GHASH operand holds H. A hash-key job running at a zeroize wrote H back after
       the clear, and a decrypt could write plaintext behind the slot overwrite
     - High
     - Zeroize first stops the engine, framer and deframer and blocks their writes, then clears the
       keys, round key, state, counter block, GHASH operand, accumulator and tag, the sequence number
       and floor, and overwrites every slot row, with ``ZEROIZE_BUSY`` set until done
     - ``test-kex-unit-zeroize`` (during a hash-key, a transmit and a decrypt job, every readable
       register cleared), the bound checkers ``kd_kex_sva`` and ``kd_kex_eng_sva`` (every engine
       working register zero after a stop), ``test-tb-kex-resets`` (zeroize in mid-message)
   * - DR-26
     - Loaded at 2^64 - 2, two sends passed the exhaustion check before the first job ran, and the
       number wrapped to 0 at encryption
     - Medium
     - The send takes the number, a send that would take all ones is refused and the number never
       wraps. ``kd_kex_sva`` checks that the number strictly rises under one key at the engine's input
     - ``test-kex-unit-seqtop`` (a load near the top, sends until refused, no repeated or wrapped
       number on the line), ``test-tb-kex-messages``, the proof ``formal-kex_keys``
   * - DR-27
     - A double error arises in a slot's ciphertext after its job, while it waits to go out. The framer
       sent the decoded word under a fresh FCS, so the far end counted a tag failure and the near end
       counted the message as sent
     - Medium
     - The framer sends an abort, counts a transmit double-error drop and frees the slot
     - ``test-kex-unit-ecc`` (double errors injected into a committed slot before it goes out, the
       abort on the line), ``test-tb-kex-faults`` (the counts at both ends)
   * - DR-28
     - The planned replay test reloaded the sender with an old number, which encrypts new data under an
       IV already used with that key. That breaks the no-repeat invariant and is not a replay. After a
       management reset software could not learn where the sender had stood either
     - Medium
     - Replays are recorded frames sent again (DR-21). ``KEX_TX_SEQ`` and ``KEX_RX_FLOOR`` can be read,
       and the no-repeat assertion covers the channel engine
     - ``test-tb-kex-replay``, ``test-tb-kex-resets`` and ``test-kex-unit-reset`` (the number and
       floor read after traffic and after each reset)
   * - DR-29
     - A 256-byte slot cannot hold the 288 bytes of header, payload, tag and FCS. A deframer that stored
       until the closing flag and checked the length only there could write a long or forged frame
       into the next slot, which may hold a message being read
     - Medium
     - A slot holds the payload only, the header and tag sit in registers beside it, the write address
       is bounded by the header's length, and a frame that runs past 12 + length + 20 bytes is dropped
       at that byte. ``kd_kex_sva`` checks that no deframer write leaves its slot
     - ``test-kex-unit-lenmis`` (frames longer and shorter than their header says, and 300 bytes
       without a flag, each dropped and counted with no other slot touched), ``test-tb-kex-replay``
