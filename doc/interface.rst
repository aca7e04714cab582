Arua-PTV interface
==================

Arua-PTV receives a 10-bit sensor stream on an AXI4-Stream slave, detects and fits particles, links them into tracks and sends track records on an AXI4-Stream master. You program it over AXI4-Lite. It has one clock and one synchronous active-low reset. The processing rules that decide every record bit are in the processing specification (Arua-PTV processing). This page covers what is seen at the ports.

Parameters
----------

=================  =======  ==================================================
Parameter          Default  Meaning
=================  =======  ==================================================
``MAX_WIDTH``      1280     Largest frame width in pixels, a multiple of 16
``MAX_HEIGHT``     1024     Largest frame height in pixels, a multiple of 16
``MAX_PARTICLES``  8192     Particles stored per frame, a power of two
``MAX_TRACKS``     8192     Live tracks, a power of two
=================  =======  ==================================================

Ports
-----

=================  =====  ======  ==============================================
Port               Dir    Width   Description
=================  =====  ======  ==============================================
``i_clk``          in     1       Clock, 480 MHz target
``i_rst_n``        in     1       Synchronous reset, active low
``i_pix_tvalid``   in     1       Sensor beat valid
``o_pix_tready``   out    1       High except in reset and the cycle after it
``i_pix_tdata``    in     40      Four pixels, pixel x+i in bits 10i+9 to 10i
``i_pix_tuser``    in     1       Start of frame, on the first beat of a frame
``i_pix_tlast``    in     1       End of line, on the last beat of every line
``o_rec_tvalid``   out    1       Record beat valid
``i_rec_tready``   in     1       Host ready
``o_rec_tdata``    out    64      Record beat
``o_rec_tlast``    out    1       Last beat of a record
``i_axil_*``       in             AXI4-Lite slave, 8-bit address, 32-bit data
``o_axil_*``       out            AXI4-Lite slave responses
``o_irq``          out    1       Interrupt, level, active high
=================  =====  ======  ==============================================

The AXI4-Lite port has the usual channels (``awvalid``, ``awready``, ``awaddr``, ``awprot``, ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``, ``arprot``, ``rvalid``, ``rready``, ``rdata``, ``rresp``). ``awprot`` and ``arprot`` are ignored.

The slave takes one write and one read at a time. Outside reset, ``awready`` is high while no write address is held and no write response waits for ``bready``, and ``wready`` is high while no write data is held and no write response waits. ``arready`` is high while no read response waits for ``rready``. Address and data of a write can arrive in either order or together, and the response follows in the cycle after the second of them is taken.

Sensor stream
-------------

A frame is ``height`` lines of ``width/4`` beats each. The first beat of a frame carries ``tuser``, and the last beat of every line carries ``tlast``. The sensor may insert idle cycles anywhere, and no blanking is needed between lines or frames. ``o_pix_tready`` is high in every cycle from the second cycle after reset, so the block never back-pressures the sensor. Whatever the block cannot hold is dropped and counted.

The block takes the register values for a frame at its start-of-frame beat. If ``CTRL.run`` is 0 at that beat, the whole frame is ignored: its beats are discarded unchecked up to the next start of frame, and no input error is counted for them. An ignored start of frame still commits the shadow registers. Frames that are processed are numbered from 0 after reset, in 24 bits that wrap.

Malformed input is handled as follows. Each case raises ``STAT_INPUT_ERR`` by one and sets the input error interrupt.

==============================  ====================================================================
Case                            Outcome
==============================  ====================================================================
Beat without ``tuser`` while    Discarded until the next start of frame. One error is counted for
no frame is open                the first such beat after a frame ends or after reset.
``tlast`` before the last beat  The line is broken at that beat.
of a line
No ``tlast`` on the last beat   The line is broken at that beat.
of a line
``tuser`` inside a frame        The line is broken at that beat, and the beat starts a new frame.
``tuser`` while the previous    The start of frame is ignored, with its frame, when the beats of the
frame's last row is still       previous frame's last row still to be evaluated outnumber the beats
being evaluated                 of one line of the new frame. This needs a narrower frame after
                                too little blanking. Its beats are discarded unchecked, and only
                                the start of frame counts an error.
``tuser`` while the peak FIFO   The start of frame is ignored, with its frame, while the peak FIFO
is congested                    holds more than 648 entries (Arua-PTV processing, Peak FIFO and
                                cap). Peaks stop entering at 640, so this needs broken frames in
                                quick succession. Its beats are discarded unchecked, and only the
                                start of frame counts an error.
==============================  ====================================================================

A line broken by ``tlast`` or by a missing ``tlast`` ends its frame, so the beats after it up to the next start of frame are beats outside a frame, and the first of them counts one more error.

When line r of a frame is broken at beat b, the frame ends with rows 0 to r-1. Beats 0 to b-1 of line r serve as the row below row r-1 when row r-1 is evaluated, and the rest of that row reads as zero. The breaking beat and every later beat up to the next start of frame are not used, except that a breaking ``tuser`` beat starts the next frame. A frame that ends with no complete row is dropped, and it takes no frame number. Extra lines after the last line of a frame are beats outside a frame. The geometry of a broken frame is still the programmed one, so the particle store writes every bin row of it.

Record stream
-------------

Every record is two 64-bit beats, and ``tlast`` is set on the second. Once ``o_rec_tvalid`` is set it stays set, with the data held, until the beat is taken. Coordinates are unsigned 11.5 fixed point in pixels, with the pixel centre at the integer value. Frame numbers are 24 bits.

Beat 0 of every record:

=======  ========  ====================================================
Bits     Field     Meaning
=======  ========  ====================================================
63:60    type      1 TRK, 2 NEW, 3 END, 4 EOB
59:56    flags     TRK and NEW: bit 0 fallback fit, bit 1 saturated.
                   END: reason (1 lost, 2 late, 3 stop).
                   EOB: bit 0 late, bit 1 skipped, bit 2 stop,
                   bit 3 counts lost.
55:32    frame     Frame number
31:0     id        Track ID (TRK, NEW, END); see EOB below
=======  ========  ====================================================

Beat 1 of TRK, NEW and END records:

=======  =====  ====================================================
Bits     Field  Meaning
=======  =====  ====================================================
63:48    x      Position x, 11.5
47:32    y      Position y, 11.5
31:16    amp    Amplitude of the centre pixel after black subtraction
                (0 in END)
15:0     age    Track age in frames
=======  =====  ====================================================

A TRK record gives a track's point in its frame. A NEW record gives the first point of a new one-point track, and has age 0. An END record gives the track's last stored position and age, with the frame of its batch. A particle that is seen in one frame only leaves as NEW, and its track ends in the next batch with END reason lost and age 0, so a host can discard such pairs.

The end-of-batch record (EOB) closes the batch of one linking. For linking k its frame field is k+1. The update pass of a run's first frame f0 has a batch of its own, with frame field f0.

======  =====================  ==================================================
Beat    Bits                   Field
======  =====================  ==================================================
0       31:16                  Detection drops of frame k+1 (FIFO full plus over
                               the cap), saturating at 65535
0       15:0                   Link drops of frame k+1 (no free track slot plus
                               late), saturating at 65535
1       63:48                  TRK records in the batch
1       47:32                  NEW records in the batch
1       31:16                  END records in the batch
1       15:0                   Particles stored for frame k+1
======  =====================  ==================================================

Track IDs are ``{generation, slot}``, with the 13-bit track slot in bits 12:0 and an 8-bit generation count in bits 20:13. Bits 31:21 are zero. Two live tracks never share an ID.

Record order
------------

The batch of linking k contains, in this order:

#. END records with reason lost or late, in track slot order.
#. For every frame-(k+1) particle in walk order (bin rows top to bottom, bins left to right, and inside a bin from the highest particle index to the lowest): a TRK record if a track holds the particle, or else a NEW record if a one-point track was started on it.
#. END records with reason late, in track slot order, only when a reopened frame-(k+1) slot cut the walk (Arua-PTV processing, Frame schedule).
#. END records with reason stop, in track slot order, after the last linking before a stop.
#. One EOB record.

The batch of a run's first frame f0 holds NEW records in walk order of frame f0, then its EOB. Batches leave in linking order, and every record of frame f, TRK, NEW and END alike, leaves in the batch whose EOB carries frame f. The record stream therefore runs two frames behind the sensor: the batch of frame k+1 leaves while frame k+3 is received.

Every detected particle leaves exactly once, as TRK, as NEW, or in a drop count, and the accounting of frame f closes in its own batch: the particles stored for frame f equal the TRK and NEW records of that batch plus its link drops. Detection drops (FIFO full and over the cap) are reported in the same EOB. The last batch of a run, with the stop bit, carries frame L+1 of the empty stand-in frame and a stored count of 0. The next run's first frame takes the same number L+1, and its own batch follows.

Registers
---------

Addresses are byte offsets. Unmapped addresses read as zero and answer SLVERR; writes to them are ignored and answer SLVERR. Every mapped access answers OKAY. A write applies only the bytes whose ``wstrb`` bit is set. A write to a read-only register is ignored and answers OKAY. Address bits 1:0 are ignored. A write takes effect in the cycle in which both its address and its data have been accepted, and ``BVALID`` rises in the next cycle. A read accepted in that same cycle returns the value before the write, and a read accepted in any later cycle returns the written value. A counter read in the same cycle as its event returns the count before the event. Bits outside the listed fields read as zero, and writes to them are ignored.

=======  ===================  ======  ================================================
Offset   Name                 Access  Contents
=======  ===================  ======  ================================================
0x00     ``ID``               RO      0x41505610: 31:8 "APV", 7:4 major and 3:0 minor
                                      version (1.0)
0x04     ``CTRL``             RW      bit 0 run (reset 0)
0x08     ``GEOM0``            RW      10:0 width (1280, or MAX_WIDTH if smaller),
                                      26:16 height (1024, or MAX_HEIGHT if smaller)
0x0C     ``GEOM1``            RW      9:0 black level (64)
0x10     ``DETECT0``          RW      0 ref (1 means 16 cells, 0 means 8; reset 1),
                                      5:4 guard (2), 25:16 min_amp (24)
0x14     ``DETECT1``          RW      6:0 censor (0x0C = 3.0), 14:8 edge (0x10 = 4.0),
                                      22:16 k (0x14 = 6.0)
0x18     ``LINK0``            RW      6:0 r1 (0x14 = 6.0), 14:8 r2 (0x0A = 2.5),
                                      22:16 rb (0x22 = 20.0, at most 0x24 = 24.0)
0x1C     ``LINK1``            RW      2:0 max_cand (4), 9:8 gap (1)
0x20     ``IRQ_STATUS``       W1C     0 batch done, 1 drop, 2 late, 3 input error,
                                      4 accounting lost
0x24     ``IRQ_ENABLE``       RW      Same bits as ``IRQ_STATUS`` (reset 0)
0x28     ``STAT_CLEAR``       WO      Writing 1 to bit 0 clears the STAT counters
                                      and the LINK figures, reads as zero
0x40     ``STAT_FRAMES``      RO      Frames processed, each counted when its first
                                      line is complete, as it takes its number
0x44     ``STAT_PEAKS``       RO      Peaks detected, stored or dropped
0x48     ``STAT_TRACKS``      RO      Live tracks now
0x4C     ``STAT_BORN``        RO      One-point tracks started (NEW records)
0x50     ``STAT_ENDED``       RO      Tracks ended, every reason
0x54     ``STAT_DROP_FIFO``   RO      Peaks dropped because the peak FIFO was full
0x58     ``STAT_DROP_CAP``    RO      Peaks dropped after the 8,192th of a frame
0x5C     ``STAT_DROP_LINK``   RO      Link drops, no free slot plus late
0x60     ``STAT_DROP_TABLE``  RO      Particles that found no free track slot
0x64     ``STAT_LATE``        RO      Tracks ended late
0x68     ``STAT_INPUT_ERR``   RO      Malformed input events
0x6C     ``STAT_DROP_LATE``   RO      Particles dropped by the late path
0x70     ``LINK_CYCLES``      RO      Cycles of the last finished linking
0x74     ``LINK_SEARCH``      RO      Cycles of its claim rounds, clearing included
0x78     ``LINK_COAST``       RO      Cycles of its coast and end pass
0x7C     ``LINK_UPDATE``      RO      Cycles of its update pass
0x80     ``LINK_TRACKS``      RO      Live tracks at its start
0x84     ``LINK_MAX``         RO      Largest ``LINK_CYCLES`` since the last clear
0x88     ``STAT_ACCT_LOST``   RO      Batches whose frame counts were lost
=======  ===================  ======  ================================================

Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared by reset and by ``STAT_CLEAR``. ``STAT_TRACKS`` is not a counter but the number of live tracks, so ``STAT_CLEAR`` leaves it as it is. It follows a change of the track table within two cycles. Every counter includes the events of a batch by the time its EOB record leaves the block, so a host that reads the counters after taking an EOB sees at least the drops and ends that batch reports. An event in the same cycle as a clear is lost. The ``LINK`` figures describe the last linking that has finished, and the update pass of a run's first frame counts as a linking with no claim rounds and no coast and end pass. A linking runs from its start, when frame k+2 has closed and linking k-1 has finished, to the cycle its EOB record enters the output FIFO. Its figures are written into the ``LINK`` registers in the next cycle, so a read accepted from the second cycle after the EOB entered the FIFO returns them. The three phase figures leave out the abort drain, the stop pass and the closing of the batch, which count in ``LINK_CYCLES`` only. The figures hold at 0xFFFFFFFF. They are cleared by reset and ``STAT_CLEAR``, and a linking whose figures are written in the cycle of a clear is lost from them like a counter event. ``STAT_CLEAR`` leaves ``IRQ_STATUS`` as it is, so an event in the cycle of a clear still sets its status bit.

Float factors
~~~~~~~~~~~~~

Fields censor, edge, k, r1, r2 and rb hold a small floating value, with a 3-bit mantissa m in bits 2:0 and a 4-bit two's complement exponent e in bits 6:3. The value is (1 + m/8) x 2^e. The defaults are exact: 3.0 is 0x0C, 4.0 is 0x10, 6.0 is 0x14, 2.5 is 0x0A and 20.0 is 0x22. The radii r1, r2 and rb are in pixels.

Illegal values
~~~~~~~~~~~~~~

The register block corrects illegal values when they are written, so a read returns the corrected value.

===========  ===================================================================
Field        Correction
===========  ===================================================================
width        Bits 1:0 are cleared, then the value is clamped to 64 to MAX_WIDTH
height       Clamped to 16 to MAX_HEIGHT
max_cand     0 becomes 1, and values above 4 become 4
r1, r2       An exponent above 2 becomes 0x17 (7.5 pixels)
rb           A value above 24 pixels (an exponent above 4, or exponent 4 with a
             mantissa above 4) becomes 0x24 (24 pixels)
===========  ===================================================================

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writes to ``CTRL``, ``GEOM``, ``DETECT`` and ``LINK`` land in shadow registers, and a read returns the shadow value. Every shadow register is copied to the active set together at the start-of-frame beat, and that frame already uses the new values. A write accepted in the same cycle as a start-of-frame beat is not part of that commit and takes effect at the next start of frame. The DETECT and GEOM values that a frame is detected with are the ones committed at its own start-of-frame beat, and that includes its last row. Linking k uses the LINK values committed at frame k+2's start of frame.

Interrupt
~~~~~~~~~

``o_irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both set. It is driven from a flop that is loaded with the next values of those two registers, so it follows a status event or a register write in the next cycle. A status bit is set by its event, and writing 1 clears it. An event in the same cycle as the clearing write keeps the bit set. Batch done is set by every EOB record in the cycle after it enters the output FIFO, drop by any of the five drop counters (FIFO, cap, link, table and late), late by a late END record, input error by any malformed input case, and accounting lost by an EOB with the counts-lost bit.

Reset
-----

Reset clears every control register, counter, slot descriptor, queue pointer and the track table's high-water mark, and sets the registers to their reset values. No RAM content is used after reset before it is written.

Reset acts at the clock edge. ``o_pix_tready``, ``o_rec_tvalid``, ``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``, ``o_axil_bvalid`` and ``o_axil_rvalid`` come from flops and are low from the first edge at which ``i_rst_n`` is low, so no port accepts or offers a transfer while the block is in reset. In the first cycle of reset they still show the state from before it, and a beat or request taken at that first edge is lost and gets no response. Beats offered during reset are lost.

The readies stay low in the first cycle after reset and are high from the second. A beat or an AXI4-Lite request offered in the first cycle after reset is therefore taken one cycle later, and the first start of frame taken after reset begins frame 0.

Timing-dependent outcomes
-------------------------

Every record depends only on the pixels and register writes, except in four cases that depend on cycle timing: a peak dropped because the peak FIFO was full, a linking that reaches its deadline (late END records and late drops), a linking skipped after long host back-pressure, and a start of frame ignored because the previous frame's last row was still being evaluated or because the peak FIFO was congested. In each of these the accounting rule of the record order section still holds, as long as linking stays fewer than 32 frames behind the latest closed frame. Beyond that, the batch is flagged as described under the frame schedule of the processing specification.
