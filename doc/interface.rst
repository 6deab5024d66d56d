======================================
Baringo-CP Interface Specification
======================================

1 Overview
==========

Baringo-CP is the coincidence processor of one ring sector of a time-of-flight
PET scanner. It takes 32 ADC lanes from eight detector blocks (four Anger
channels A, B, C and D per block) and one stream of TDC hit words. It forms
singles with a crystal address, a calibrated energy and a 56-bit timestamp,
exchanges them with up to eight opposing sectors over 128-bit AXI4-Stream
links, forms prompt and delayed coincidences and writes 64-bit list-mode words.
Software configures it over APB4.

The block runs on one clock, ``clk``, at 360 MHz. Every port is synchronous to
``clk`` except ``gate_in``. Reset is the synchronous active-low input
``rst_n``, and there is one reset domain.

Rated load is 500 k singles/s per block, or 4 M/s for the instance, which is
one local single per 90 clocks. Eight imports add up to 32 M/s of remote
singles to the merge and the comparators.

The units are listed below in datapath order.

==================  ==========================================================
Unit                Function
==================  ==========================================================
brg_adc_ingest      baselines, block triggers, sample store writes
brg_pulse_eng       sample store, trigger queue, pile-up policy, FIR
brg_anger           sum, X and Y ratios, position map lookup
brg_energy          per-crystal gain, energy window, histograms
brg_tdc             coarse extension, fine tables, code-density builder
brg_match           join of events and hits, orphans, skew
brg_sort            32-entry ordered buffer, watermark release
brg_xchg            export, eight imports, ownership, tournament merge
brg_coinc           prompt and delayed window comparators, TOF
brg_lm              list-mode words, tags, snapshots, drop accounting, packing
brg_csr             APB4 registers, counters, tables, time base, clock gates
brg_live            dead strobes per block and singles per crystal in frames
==================  ==========================================================

2 Conventions
=============

2.1 Time
--------

A timestamp is 56 bits: a 44-bit coarse count of ``clk`` periods in bits
[55:12] and a 12-bit fraction (1/4096 of a period, 0.678 ps) in bits [11:0].
The time base ``now`` is a 44-bit counter that advances by one every clock.

Every comparison of two times is modular. ``a < b`` holds when the most
significant bit of ``a - b``, taken on the full width of the operands, is set.
No unit relies on time being below 2^44, because the time base can be preset
near the wrap. Where a coarse time is compared with a timestamp, it is first
shifted left by 12 (``T << 12``).

Every held time (the sorter's last beat, each merge input's frontier, the
merge output time, an open window, a tag deadline) has a valid flag that reset
and every time-base load clear.

2.2 Crystal address
-------------------

A crystal address is 15 bits: sector [14:11], block [10:8] and crystal [7:0],
the crystal being row-major in the 16 x 16 array of the block. The local sector
is SECTOR_ID. A local crystal index (11 bits) is ``block * 256 + crystal``.

A block can be a two-layer array for depth of interaction, in which the second
layer's crystals sit half a pitch from the first layer's. Each layer's light
pattern then falls at places of its own in the flood map, and the position map
names the layer as well as the crystal (section 8.3). The layer (0 or 1) is not
part of the crystal address. It travels beside it, in every single, link beat
and pair, and a single-layer block reports layer 0. A layered crystal index
(12 bits) is ``layer * 2048 + block * 256 + crystal``.

2.3 Streams
-----------

A stream beat is a single or a watermark. A watermark with time ``w`` promises
that no later beat of the same stream has a timestamp below ``w``. Every
stream (sorter output, export, each import, merge output, comparator output)
is in non-decreasing time order, so a single also acts as a watermark at its
own time. A watermark is sent only when it is later than the last beat of its
stream, and never repeats one.

Links between units are valid-only, carry at most one record per clock and
always accept. Storage that can fill drops and counts.

3 Ports
=======

3.1 Port list
-------------

The ports of ``brg_top`` are listed below.

================  =====  =====  ===================================================
Port              Dir    Width  Description
================  =====  =====  ===================================================
clk               in     1      clock, 360 MHz
rst_n             in     1      synchronous reset, active low
adc_strobe        in     1      ADC lanes valid, nominally every fourth clock
adc_data          in     384    32 lanes of 12 bits, lane ``4 * block + channel``
tdc_valid         in     1      TDC word valid
tdc_word          in     32     TDC hit word (section 5.1)
gate_in           in     1      gating input, asynchronous
time_sync         in     1      time-base load request, rising edge
test_cg_en        in     1      forces every clock gate open (scan)
psel              in     1      APB4 select
penable           in     1      APB4 enable
pwrite            in     1      APB4 write
paddr             in     16     APB4 byte address
pwdata            in     32     APB4 write data
pstrb             in     4      APB4 write strobes
pprot             in     3      APB4 protection, ignored
prdata            out    32     APB4 read data
pready            out    1      APB4 ready
pslverr           out    1      APB4 error
m_exp_tvalid      out    1      export valid
m_exp_tready      in     1      export ready
m_exp_tdata       out    128    export beat (section 4)
s_imp_tvalid      in     8      import valid, one per import
s_imp_tready      out    8      import ready, one per import
s_imp_tdata       in     1024   import beats, import ``i`` in ``[128 * i +: 128]``
m_lm_tvalid       out    1      list-mode valid
m_lm_tready       in     1      list-mode ready
m_lm_tdata        out    64     list-mode word (section 5.2)
irq               out    1      interrupt, active high, level
================  =====  =====  ===================================================

3.2 ADC lanes
-------------

Lane ``4 * block + channel`` (channels A = 0, B = 1, C = 2, D = 3) sits in
``adc_data[lane * 12 +: 12]`` as an unsigned 12-bit sample. All 32 lanes are
sampled in the clock in which ``adc_strobe`` is high. A strobe is accepted when
``rst_n`` is high and at least four clocks have passed since the previous
accepted strobe. The first strobe after reset is always accepted. A strobe
closer than four clocks to the previous one is ignored and counted in
CNT_STROBE_ERR (section 8.10). Each accepted strobe has a 16-bit sample
index, which is 0 for the first accepted strobe after reset and wraps at 2^16.

3.3 TDC words
-------------

A word is taken in every clock in which ``tdc_valid`` is high. There is no
backpressure. The word is accepted while CTRL.RUN is set and otherwise
discarded and counted in CNT_TDC_DISCARD (section 8.10). RUN is sampled in
the same clock as the word.

3.4 Gating, time sync and test
------------------------------

``gate_in`` passes through a two-flop synchronizer. An edge of the
synchronized signal is timestamped with ``now`` of the clock in which the
synchronized value changes, and gives a gating tag when CTRL.GATE_RISE
(rising) or CTRL.GATE_FALL (falling) is set. Edges in the first three clocks
after ``rst_n`` rises are ignored.

``time_sync`` is synchronous. A rising edge (high in a clock after a low clock)
loads the time base from TIME_PRESET while STATUS.IDLE is set, so ``now``
equals TIME_PRESET in the second clock after the clock of the edge, as after
CMD.TIME_LOAD. Otherwise the edge is ignored and
IRQ_TIME_IGNORED is set.

``test_cg_en`` holds every clock gate open but the write and carry gates of
section 13, which act as enables of the storage they drive. Clock gating is functionally transparent: every port and
register behaves identically for every setting of ``test_cg_en``,
CG_CTRL.CG_ENABLE and CG_CTRL.CG_FORCE. The one exception is
the PE_BUSY counter, which depends on CG_ENABLE and CG_FORCE (section 13).

3.5 APB4
--------

The slave has 32-bit data and a 16-bit byte address. A transfer has a setup
clock and an access phase. A register access completes in the first access
clock (``pready`` high, no wait state), so the slave takes one transfer per
two clocks. A TBL_DATA access that goes ahead has 2 to 9 wait states, because
``pready`` rises in the clock after the owning unit answers (section 9.2).
``pslverr`` is high with ``pready``
on an error (section 6.4). ``pstrb`` masks the bytes of every register write
except TBL_DATA, where only ``4'hF`` is allowed. Reads return the full
word.

3.6 Export and imports
----------------------

The export and the eight imports follow AXI4-Stream with ``tvalid``,
``tready`` and ``tdata`` only. A beat moves in a clock in which both
``tvalid`` and ``tready`` are high. ``m_exp_tvalid``, once high, stays high
with stable data until the beat moves.

``s_imp_tready[i]`` is high when the block is out of reset, IMPORT_CFG[i].EN
is set and the import FIFO has room. While CTRL.RUN is clear an enabled import
is always ready, and its beats are discarded. A disabled import holds
``s_imp_tready[i]`` low.

Every beat is classified by the value of CTRL.RUN in force at the clock edge
that accepts it, which is the value the register holds in the clock in which
``tvalid`` and ``tready`` are both high. CTRL is written at the rising edge
that ends the access phase of its APB write (the edge at which ``psel``,
``penable`` and ``pready`` are high), and the imports read the register with
no stage in between. A beat accepted at that same edge is therefore classified
by the old value of RUN, and a beat accepted at any later edge by the new
value. The classes are listed below. Watermarks follow the same rule.

=========  ======================  ================================================
RUN        Beat                    Outcome at acceptance
=========  ======================  ================================================
set        single                  counted in IMPORT_SINGLES, enters the import FIFO
set        watermark               not counted, enters the import FIFO
set        invalid type            dropped, counted in IMPORT_ORDER
clear      any                     discarded, counted in IMPORT_DISCARD
=========  ======================  ================================================

Each accepted beat is classified once, at acceptance. A beat that entered the
import FIFO and is still held in the FIFO or the merge leaf when RUN or EN is
cleared is drained afterwards and counted in IMPORT_DISCARD as it leaves
(section 8.8), so such a single counts in both IMPORT_SINGLES and
IMPORT_DISCARD.

3.7 List-mode output
--------------------

``m_lm_tvalid`` is high while the 64-entry output FIFO holds a word. A word
stays stable until it moves. The output follows the same AXI4-Stream subset.
With CTRL.LM_COMPRESS set at the last RUN rise, coincidences leave in packed
words (section 8.13).

3.8 Interrupt
-------------

``irq`` is registered. It is high in every clock that follows a clock in
which ``IRQ_STATUS & IRQ_MASK`` is non-zero.

3.9 Ports during reset
----------------------

While ``rst_n`` is low, ``s_imp_tready``, ``pready``, ``m_exp_tvalid`` and
``m_lm_tvalid`` are low, and ``adc_strobe``, ``tdc_valid``, ``gate_in`` and
``time_sync`` are ignored. The first clock after ``rst_n`` rises accepts an
APB transfer, an import beat, a strobe and a TDC word.

4 Link Beats
============

A link beat on the export or an import is 128 bits. Its fields are listed
below. Bits not listed are zero when sent and ignored when received.

==========  =========  ===================================================
Bits        Field      Meaning
==========  =========  ===================================================
[127:126]   type       01 single, 10 watermark, 00 and 11 invalid
[123:120]   sector     SECTOR_ID of the sender
[87]        layer      single only, layer of the crystal
[86:71]     energy     single only, 16-bit energy E
[70:56]     crystal    single only, crystal address
[55:0]      time       timestamp of a single, or time of a watermark
==========  =========  ===================================================

A watermark sends the single-only fields as zero, and a receiver ignores them.

A received beat of an invalid type is dropped and counted as an import order
error. The sector field is informational and not checked on receipt. The
sector used by the comparators is ``crystal[14:11]``.

5 Word Formats
==============

5.1 TDC hit word
----------------

The TDC word is split as follows.

=========  ===========  ====================================
Bits       Field        Meaning
=========  ===========  ====================================
[31:29]    block        detector block
[28:22]    code         fine code, index into FINE
[21:0]     coarse       low 22 bits of the coarse hit time
=========  ===========  ====================================

5.2 List-mode words
-------------------

The kind in bits [63:62] selects the format. A coincidence word (kind 00
prompt, 01 delayed) has two formats. The standard format is laid out as
follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[63:62]    kind         00 prompt, 01 delayed
[61:47]    crystal A    lower crystal address of the pair
[46:32]    crystal B    higher crystal address of the pair
[31:16]    TOF          signed, LSB 1/2048 period (1.356 ps), section 8.9
[15:8]     energy A     ``min(E_A >> LM_ESHIFT, 255)``
[7:0]      energy B     ``min(E_B >> LM_ESHIFT, 255)``
=========  ===========  ==================================================

The layer format keeps bits [63:16] and gives each energy field's top bit to
the layer of its crystal, as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[15]       layer A      layer of crystal A
[14:8]     energy A     ``min(E_A >> (LM_ESHIFT + 1), 127)``
[7]        layer B      layer of crystal B
[6:0]      energy B     ``min(E_B >> (LM_ESHIFT + 1), 127)``
=========  ===========  ==================================================

The format in use is the value of CTRL.LM_DOI at the last rising edge of
CTRL.RUN, and the standard format from reset until then. With CTRL.LM_COMPRESS
set at that edge, the coincidence words are coded as records in packed words
of kind 00 (section 8.13), and no word of kind 01 is written. Every coincidence
word and time tag written to the output FIFO from the clock after that edge
uses it, so the format never changes while RUN stays set. A word of a pair
that was formed before a stop and is written after the next start takes the
new format, so software that changes LM_DOI waits for STATUS.IDLE before it
sets RUN again.

A tag word has kind 10 and a subtype in [61:58]. Its formats are listed below.
Bits not listed are zero.

=======  ===========  ===================================================
Subtype  Name         Payload
=======  ===========  ===================================================
0        time tag     [56] format (1 layer, 0 standard), [55] packed (1 compressed),
                      [43:0] tag time T (coarse)
1        gating tag   [57] edge (1 rising, 0 falling), [43:0] coarse time
2        drop tag     [31:0] words dropped since the previous drop tag
3        frame mark   live-time frame header or trailer (below)
4        dead word    live-time dead strobes of one block (below)
5        pair word    live-time singles of two crystals (below)
6        format word  settings of the run from a RUN rise (section 8.13.5)
7        randoms      singles-rate randoms estimate or randoms trailer (below)
=======  ===========  ===================================================

The drop count saturates at 2^32 - 1.

The live-time words of section 8.12 carry the low two bits of their frame
number ``k`` in [57:56], so that software can match them. Bit 55 of a frame
mark tells the header (0) from the trailer (1). The header is laid out as
follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[57:56]    frame        ``k mod 4``
[55]       trailer      0
[54]       open         the frame was opened by a RUN rise, not by the previous frame's end
[53]       stop         the last frame of a measurement, ended at the drain after RUN fell
[52:48]    log2         LT_LOG2 of the measurement, 18 to 30
[47:44]    window       ``W - 1``, ``W`` the measurement's WINDOW (section 8.14.1)
[43:0]     start        frame start time ``k * 2^LT_LOG2`` (coarse)
=========  ===========  ==================================================

The trailer is laid out as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[57:56]    frame        ``k mod 4``
[55]       trailer      1
[54]       saturated    a count of the frame was read at 2^19 - 1
[53:43]    lost         pair words dropped at the sweep's deadline
[42:32]    written      pair words taken by list mode
[30:0]     span         measured span in periods (section 8.12.3)
=========  ===========  ==================================================

The dead word and the pair word are laid out as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[57:56]    frame        ``k mod 4``, both words
[34:32]    block        dead word: detector block
[28:0]     dead         dead word: dead strobes of the block in the frame
[47:38]    pair         pair word: index ``i``, crystals ``2i`` and ``2i + 1``
[37:19]    count odd    pair word: singles of local crystal ``2i + 1``
[18:0]     count even   pair word: singles of local crystal ``2i``
=========  ===========  ==================================================

A pair index is ``block * 128 + crystal / 2``. A pair word is written only
when one of its counts is non-zero.

The randoms words of section 8.14 also carry the frame in [57:56], and bit 55
tells an estimate word (0) from the randoms trailer (1). The estimate word is
laid out as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[57:56]    frame        ``k mod 4``
[55]       end          0
[54]       saturated    ``N_b`` or ``M_jk`` read at ``2^27 - 1``
[53:51]    b            local block
[50:48]    j            import
[47:45]    k            remote block
[39:32]    exponent     ``e``, two's complement
[31:0]     mantissa     ``m``, bit 31 set, ``R = m * 2^e``
=========  ===========  ==================================================

The randoms trailer is laid out as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[57:56]    frame        ``k mod 4``
[55]       end          1
[54]       saturated    a randoms count of the frame was read at ``2^27 - 1``
[53:43]    lost         estimate words dropped at the sweep's deadline
[42:32]    written      estimate words taken by list mode
=========  ===========  ==================================================

A counter snapshot is 64 words of kind 11, one per counter index 0 to 63,
in index order. Its fields are listed below. Bits [47:32] are zero.

=========  ===========  ===================================================
Bits       Field        Meaning
=========  ===========  ===================================================
[63:62]    kind         11
[61:56]    index        counter index (section 7)
[55:48]    sequence     snapshot number mod 256, 0 for the first after reset
[31:0]     value        counter value latched at the snapshot
=========  ===========  ===================================================

6 Registers
===========

6.1 Register map
----------------

Every register is 32 bits. Access types are RW (read-write), RO (read only),
WO (write only, reads as zero) and W1C (write one to clear). Reset values
apply to the whole register. Addresses that are not listed are unmapped.

=============  ===============  ======  ============  ===================================
Address        Name             Access  Reset         Content
=============  ===============  ======  ============  ===================================
0x0000         ID               RO      0x42524701    block identifier
0x0004         CTRL             RW      0x00000000    control bits
0x0008         STATUS           RO      see 6.2       state
0x000C         CMD              WO      0x00000000    commands, write one to act
0x0010         IRQ_STATUS       W1C     0x00000000    interrupt causes
0x0014         IRQ_MASK         RW      0x00000000    interrupt enables
0x0018         SECTOR_ID        RW      0x00000000    [3:0] local sector, written while idle
0x001C         CG_CTRL          RW      0x00000001    clock-gate control
0x0020         TIME_PRESET_L    RW      0x00000000    [31:0] preset, coarse bits 31:0
0x0024         TIME_PRESET_H    RW      0x00000000    [11:0] preset, coarse bits 43:32
0x0028         TIME_NOW_L       RO      0x00000000    [31:0] ``now`` bits 31:0
0x002C         TIME_NOW_H       RO      0x00000000    [11:0] latched ``now`` bits 43:32
0x0030         BASELINE_HOLD    RW      0x00000008    [7:0] strobes
0x0034         PILEUP_STEP      RW      0x00000190    [15:0] signed, block-sum units
0x0038         PILEUP_LEN       RW      0x00000020    [7:0] samples
0x003C         FREEZE_MAX       RW      0x00000400    [15:0] strobes
0x0040         BLOCK_KERNEL     RW      0x00000000    [4b+3:4b] kernel slot of block b
0x0044         E_LOW            RW      0x00000000    [15:0] lower energy limit
0x0048         E_HIGH           RW      0x0000FFFF    [15:0] upper energy limit
0x004C         FLOOD_BLOCK      RW      0x00000000    [2:0] block of the flood histogram
0x0050         SPEC_SHIFT       RW      0x00000000    [3:0] spectrum bin shift
0x0054         CD_BLOCK         RW      0x00000000    [2:0] code-density block
0x0058         CD_LOG2          RW      0x00000010    [4:0] log2 of the hit total, 12 to 24
0x005C         MATCH_OFFSET     RW      0x00000000    [15:0] signed, periods
0x0060         MATCH_TOL        RW      0x00000008    [7:0] periods
0x0064         HIT_TIMEOUT      RW      0x00000800    [15:0] clocks
0x0068         SORT_LATENCY     RW      0x00000400    [15:0] L, periods
0x006C         WM_INTERVAL      RW      0x00000100    [15:0] clocks
0x0070         STALE_LIMIT      RW      0x00000400    [15:0] periods
0x0074         WINDOW           RW      0x00000004    [4:0] periods, 1 to 16
0x0078         FAN              RW      0x0000FFFE    [15:0] accepted sector offsets
0x007C         DELAY_OFFSET     RW      0x00000200    [9:0] periods, 32 to 1023
0x0080         LM_ESHIFT        RW      0x00000008    [3:0] list-mode energy shift
0x0084         TAG_INTERVAL     RW      0x00000000    [31:0] periods, 0 stops time tags
0x0088         SNAP_INTERVAL    RW      0x00000000    [31:0] periods, 0 stops periodic snapshots
0x008C         VERSION          RO      0x00000108    release, major [15:8], minor [7:0]
0x0090         ICS_E_LOW        RW      0x00000000    [15:0] lower energy limit of a partial
0x0094         ICS_WINDOW       RW      0x00000001    [2:0] recovery window, periods, 1 to 4
0x0098 + 4k    ICS_ADJ[k]       RW      0x00000000    block adjacency rows ``4k`` to ``4k + 3``, k = 0, 1
0x00A0 + 4b    TRIG_THRESH[b]   RW      0x000000C8    [15:0] signed, b = 0 to 7
0x00C0 + 4b    REARM_THRESH[b]  RW      0x00000064    [15:0] signed, b = 0 to 7
0x00E0 + 4i    IMPORT_CFG[i]    RW      0x00000000    import ``i``, i = 0 to 7
0x0100         TBL_SEL          RW      0x00000000    [3:0] table id (section 9)
0x0104         TBL_ADDR         RW      0x00000000    [15:0] table address, auto-increment
0x0108         TBL_DATA         RW      n/a           table data port
0x010C         LT_LOG2          RW      0x00000018    [4:0] log2 of the live-time frame, periods
0x0110         LM_TOF_SHIFT     RW      0x00000000    [2:0] TOF shift of a record, 0 to 7
0x0114         LM_TOF_SHORT     RW      0x0000000C    [3:0] short TOF width, 4 to 15
0x0118         LM_E_DROP        RW      0x00000000    [0] energies left out of records
0x011C         LM_E_SHORT       RW      0x00000007    [2:0] short energy width, 1 to 7
0x0120         LM_E_BASE        RW      0x00000000    [7:0] base of the short energy code
0x0124         LM_FLUSH         RW      0x00000200    [15:0] flush timeout, periods, 1 to 65535
0x0128         WALK_CTRL        RW      0x00000000    [0] WALK_EN, written while idle (8.6.1)
0x0180 + 4i    SPEC_SEL[i]      RW      0x00000000    spectrum select ``i``, i = 0 to 31
0x0200 + 4i    COUNTER[i]       RO      0x00000000    counter ``i``, i = 0 to 63
=============  ===============  ======  ============  ===================================

A register write takes effect at the rising edge that ends its access phase,
and the units see the new value from the following clock. Bits above the
listed field of a register read as zero and are ignored on write. A write of a
value outside the stated range of WINDOW, DELAY_OFFSET or ICS_WINDOW is
stored, and the behaviour that follows is not specified. CD_LOG2 stores and reads back the
written value, and the TDC uses it clamped to 12 to 24. LT_LOG2 likewise
reads back as written, and brg_live uses it clamped to 18 to 30. LM_TOF_SHORT
and LM_E_SHORT read back as written and are used clamped to 4 to 15 and 1 to
7, and LM_FLUSH is used as 1 when written 0. VERSION holds the release of the
design, 1.8.

6.2 Register fields
-------------------

The fields of CTRL are listed below.

=====  =================  ==========================================================
Bit    Field              Function when set
=====  =================  ==========================================================
0      RUN                triggers, TDC input and imports run
1      REJECT_BOTH        pile-up policy reject-both (clear: keep-first)
2      FLOOD_WINDOW_ONLY  flood histogram counts only full events inside the energy window
3      CD_MODE            code-density counting
4      DELAYED_EN         delayed comparator runs
5      TAG_EN             periodic time tags
6      SNAP_PERIODIC      periodic counter snapshots
7      GATE_RISE          gating tags on rising edges of ``gate_in``
8      GATE_FALL          gating tags on falling edges of ``gate_in``
9      LM_DOI             layer format of coincidence words from the next RUN rise (5.2)
10     ICS_EN             events with ICS_E_LOW <= E < E_LOW become partials (8.7.1)
11     LT_EN              live-time measurement from the next RUN rise (8.12)
12     LM_COMPRESS        packed coincidence records from the next RUN rise (8.13)
13     RS_EN              singles-rate randoms with the next live-time measurement (8.14)
=====  =================  ==========================================================

The fields of STATUS are listed below. After reset STATUS reads 0x07FF0000
while brg_live clears its RAM (section 8.12.5), and 0x0FFF0001 from then on.

=======  ===============  ===========================================================
Bits     Field            Meaning
=======  ===============  ===========================================================
0        IDLE             RUN clear and every unit idle
1        CD_DONE          code-density total reached
2        SNAP_BUSY        reserved, reads 0
[15:8]   IMPORT_STALE     import ``i`` is stale (bit 8 + i)
[27:16]  UNIT_IDLE        unit ``u`` holds no work (bit 16 + u, order of section 6.3)
=======  ===============  ===========================================================

The command bits of CMD are listed below. Several bits can be written at
once, and each acts. Commands marked IDLE act only while STATUS.IDLE is set,
and otherwise are ignored and set the interrupt bit named.

=====  ============  =====  ==============================================================
Bit    Command       When   Action
=====  ============  =====  ==============================================================
0      TIME_LOAD     IDLE   load ``now`` from TIME_PRESET, else IRQ_TIME_IGNORED
1      SNAPSHOT      any    counter snapshot (section 8.10)
2      FLOOD_CLEAR   IDLE   zero the flood histogram, else IRQ_CMD_IGNORED
3      SPEC_CLEAR    IDLE   zero the spectra, else IRQ_CMD_IGNORED
4      CD_BUILD      IDLE   build FINE[CD_BLOCK] (section 8.5), else IRQ_CMD_IGNORED
5      CD_CLEAR      IDLE   zero the code-density bins and CD_DONE, else IRQ_CMD_IGNORED
6      CNT_CLEAR     any    zero every counter
=====  ============  =====  ==============================================================

A command takes effect in the clock after the APB access phase. A TIME_LOAD
therefore shows TIME_PRESET in ``now`` two clocks after the access phase.
STATUS.IDLE reads clear for three clocks after every accepted FLOOD_CLEAR,
SPEC_CLEAR, CD_BUILD or CD_CLEAR, and stays clear while the pass runs. It
also reads clear from the clock in which a SNAPSHOT takes effect or a snapshot
deadline falls due until the last word of that snapshot, and of any request
held meanwhile, has been written. A STATUS read that directly follows a
SNAPSHOT write therefore finds IDLE clear. TIME_LOAD and CNT_CLEAR are complete
in the clock in which they take effect and do not clear STATUS.IDLE.

The interrupt causes in IRQ_STATUS (and the enables at the same positions of
IRQ_MASK) are listed below. A bit is set by its event and cleared by writing
one. An event and a clear in one clock leave the bit set.

=====  ================  ==========================================================
Bit    Name              Set by
=====  ================  ==========================================================
0      TIME_IGNORED      time load (``time_sync`` or CMD) while STATUS.IDLE is clear
1      CMD_IGNORED       IDLE-only command while STATUS.IDLE is clear
2      CD_DONE           rising edge of STATUS.CD_DONE
3      IMPORT_STALE      rising edge of any IMPORT_STALE bit
4      LM_DROP           any list-mode word dropped
5      QUEUE_OVF         a trigger dropped for a full queue or pending register
6      SORT_LATE         a late single
7      IMPORT_ORDER      an import order error
8      STROBE_ERR        a strobe closer than four clocks, with its count (section 8.10)
=====  ================  ==========================================================

The fields of CG_CTRL are listed below.

=========  =========  =====================================================
Bits       Field      Function
=========  =========  =====================================================
0          CG_ENABLE  clock gating enabled (clear: every gate open)
[27:16]    CG_FORCE   gate of unit ``u`` held open (bit 16 + u)
=========  =========  =====================================================

The fields of IMPORT_CFG[i] are listed below.

=======  =========  ===================================================
Bits     Field      Function
=======  =========  ===================================================
0        EN         import takes part in the merge
1        OWNED      pairs with this import are formed in this instance
[7:4]    SECTOR     sector behind the import, for software
=======  =========  ===================================================

The fields of SPEC_SEL[i] are listed below.

=======  =========  ===================================================
Bits     Field      Function
=======  =========  ===================================================
[10:0]   CRYSTAL    local crystal index ``block * 256 + crystal``
11       LAYER      layer of the crystal
16       EN         spectrum ``i`` counts
=======  =========  ===================================================

ICS_ADJ[0] and ICS_ADJ[1] hold an 8 x 8 matrix of the sector's blocks, one
byte per row. Bit ``8 * (r mod 4) + c`` of ICS_ADJ[r div 4] marks block ``c``
as adjacent to block ``r``. Blocks ``a`` and ``b`` are adjacent when ``a`` and
``b`` differ and bit ``(a, b)`` or bit ``(b, a)`` is set, so the matrix acts as
its symmetric closure and its diagonal is ignored. The registers read back as
written. Blocks of other sectors are never adjacent.

=======  =========  ===================================================
Bits     Field      Function
=======  =========  ===================================================
[7:0]    ROW0       ICS_ADJ[0]: blocks adjacent to block 0; ICS_ADJ[1]: to block 4
[15:8]   ROW1       blocks adjacent to block 1 (ICS_ADJ[1]: block 5)
[23:16]  ROW2       blocks adjacent to block 2 (ICS_ADJ[1]: block 6)
[31:24]  ROW3       blocks adjacent to block 3 (ICS_ADJ[1]: block 7)
=======  =========  ===================================================

A TIME_NOW_L read returns ``now`` of its setup clock and latches
``now[43:32]``, which the next TIME_NOW_H read returns.

WALK_CTRL holds one field, WALK_EN in bit 0, which turns on the time-walk
correction of section 8.6.1. It can be written only while STATUS.IDLE is set;
a write at any other time ends with PSLVERR and changes nothing (section 6.4).
It reads back at any time. Reset clears it.

6.3 Unit numbers
----------------

The unit numbers used by CG_FORCE and UNIT_IDLE are listed below.

=====  ===============    =====  ===============
Unit   Name               Unit   Name
=====  ===============    =====  ===============
0      brg_adc_ingest     6      brg_sort
1      brg_pulse_eng      7      brg_xchg
2      brg_anger          8      brg_coinc
3      brg_energy         9      brg_lm
4      brg_tdc            10     brg_csr (always idle)
5      brg_match          11     brg_live
=====  ===============    =====  ===============

A unit is idle when it holds no work: its storage is empty, nothing is in
flight and no command pass runs. A due timer and a held tag count as work only
while a beat of the stream will still reach them. A merge output behind the
frontier of a merge input and a time or gating tag at or below the prompt
watermark keep their unit busy, and after RUN falls so do the sorter's drain
watermarks (section 8.7). Note that brg_lm is not idle while its output FIFO
holds words, so a stalled list-mode output keeps STATUS.IDLE clear.

6.4 Errors
----------

An access ends with PSLVERR in these cases, and has no other effect:

* an unmapped address,
* an address that is not a multiple of four,
* a write to an RO register,
* a TBL_DATA access while STATUS.IDLE is clear,
* a SECTOR_ID write while STATUS.IDLE is clear,
* a WALK_CTRL write while STATUS.IDLE is clear,
* a TBL_DATA write with ``pstrb`` other than ``4'hF``,
* a TBL_DATA access with an unknown TBL_SEL or with TBL_ADDR at or beyond the
  size of the selected table.

An access that ends with PSLVERR completes in the first access clock and does
not advance TBL_ADDR. ``pprot`` is ignored.

7 Counters
==========

Each counter is 32 bits, wraps at 2^32 and is read at COUNTER[i]. A unit adds
an amount of 0 to 31 in one clock. CMD.CNT_CLEAR zeroes every counter, and a
clear and an increment in one clock leave the counter at the increment. The
counters are listed below. Indices 59 to 63 read as zero. The counters sit
behind clock gates by group. A group's gate opens only in a clock with an
increment to one of its counters or a clear, and reset, CG_ENABLE clear or the
CG_FORCE bit of brg_csr hold it open.

=====  =====================  ==================================================================
Index  Name                   Counts
=====  =====================  ==================================================================
0      TRIGGERS               threshold triggers fired (RUN set)
1      TAIL_TRIGGERS          tail (pile-up) triggers fired
2      STROBE_ERR             strobes ignored for being closer than four clocks
3      QUEUE_OVF              triggers dropped for a full pending register or trigger queue
4      STALE                  stale records
5      PILEUP                 pile-up records
6      PE_EVENTS              ok records leaving the pulse engine
7      PE_BUSY                clocks with the pulse engine's core gate enable high (section 13)
8      SUM_ZERO               ok events with S = 0
9      ENERGY_REJECT          events outside the energy window
10     HIST_DROP              histogram updates dropped for a full update FIFO or a clear pass
11     TDC_HITS               TDC words accepted
12     TDC_DISCARD            TDC words discarded while RUN is clear
13     TDC_ORPHAN             hits removed without a match
14     ADC_ORPHAN             ok events without a matching hit
15     SINGLES                singles and partials leaving the matcher
16     SORT_LATE              singles dropped by the sorter as late
17     SORT_EARLY             releases forced by a full sorter
18     EXPORT_SINGLES         singles written to the export FIFO
19     EXPORT_DROP            singles dropped for a full export FIFO
20     LOCAL_OVF              singles dropped for a full local merge FIFO
21     IMPORT_SINGLES         single beats accepted on imports with RUN set (section 3.6)
22     IMPORT_DISCARD         beats accepted with RUN clear, and beats drained when RUN or EN clears
23     IMPORT_ORDER           import beats dropped as invalid or out of order
24     IMPORT_STALE           stale episodes, one per import per episode
25     P_PAIRS                prompt pairs emitted
26     P_ELSEWHERE            prompt pairs not owned, formed by another instance
27     P_MULT_LOCAL           local members of prompt groups counted as multiples
28     P_MULT_IMPORT          import members of prompt groups counted as multiples
29     P_UNPAIRED_LOCAL       local members of prompt groups without a valid pair
30     P_UNPAIRED_IMPORT      import members of prompt groups without a valid pair
31     P_OVF_LOCAL            local 17th and later members of prompt groups
32     P_OVF_IMPORT           import 17th and later members of prompt groups
33-40  D_*                    the same eight counts for the delayed comparator
41     DELAY_DROP             singles dropped on the delayed path for a full FIFO
42     LM_WORDS               words written to the list-mode FIFO
43     LM_DROP_PROMPT         prompt words dropped
44     LM_DROP_DELAYED        delayed words dropped
45     LM_DROP_TAG            time and gating tags dropped
46     LM_DROP_SNAPSHOT       snapshot words dropped
47     TIME_TAGS              time tags that fell due
48     GATE_TAGS              enabled gating edges, including those dropped for a held tag
49     SNAPSHOTS              snapshots latched
50     DELAY_FLUSH            singles discarded from the delayed path when DELAYED_EN clears
51     ICS_RECOVERED          recovered singles, each joined from two partials (8.7.1)
52     ICS_UNPAIRED           partials released by the sorter without a partner (8.7.1)
53     LT_FRAMES              live-time frames swept (8.12.4)
54     LT_SATURATED           live-time counts read by a sweep at 2^19 - 1
55     LT_DROP                local singles not counted for live time (8.12.2)
56     LM_DROP_LIVE           live-time words dropped at a sweep's deadline (8.12.4)
57     LM_COUNT_RECORDS       records packed (8.13)
58     LM_PACKED_WORDS        packed words written (8.13)
=====  =====================  ==================================================================

8 Processing
============

8.1 Ingest
----------

Per lane, the baseline ``bl`` is 16 bits unsigned with four fraction bits
(12.4) and resets to 0x8000 (2048.0). On each accepted strobe, with ``s`` the
sample and ``bl`` the baseline before this strobe:

* ``sub = (s << 4) - bl`` (signed),
* block sum ``sum = (sub_A + sub_B + sub_C + sub_D) >>> 4``, arithmetic
  (floor), saturated to 16 bits signed,
* rise ``rise = sum - prev_sum``, where ``prev_sum`` is the block sum of the
  previous accepted strobe (0 after reset),
* if the block is not frozen, ``bl = bl + (((s << 4) - bl) >>> 4)``.

TRIG_THRESH, REARM_THRESH and PILEUP_STEP are signed and compared with the
signed sum and rise. Each block has the state listed below, all cleared by
reset to the value shown.

===============  =====  ========================================================
State            Reset  Meaning
===============  =====  ========================================================
armed            1      threshold trigger possible
step_ready       0      tail trigger possible
gap              255    accepted strobes since the last trigger, saturating at 255
hold_left        0      strobes of freeze left after the sum fell below re-arm
freeze_len       0      consecutive frozen strobes
lifted           0      freeze lifted by FREEZE_MAX
===============  =====  ========================================================

The trigger rules are applied on every accepted strobe in this order:

1. If ``armed`` and ``sum >= TRIG_THRESH``, a threshold trigger fires and
   ``armed`` is cleared.
2. Otherwise, if not ``armed``, ``step_ready`` and ``rise > PILEUP_STEP``, a
   tail trigger fires.
3. ``step_ready`` is cleared if a trigger fired in this strobe, else set if
   ``rise <= PILEUP_STEP``, else held.
4. If not ``armed`` before this strobe and ``sum < REARM_THRESH``, ``armed``
   is set.
5. ``gap`` is first incremented (saturating). A trigger is ``close`` when
   ``gap < PILEUP_LEN``, and ``gap`` is then zeroed. A trigger one strobe
   after the previous one thus has a gap of 1.

While RUN is clear, no trigger fires. The rules still run, and a trigger that
would have fired clears ``armed`` and ``step_ready`` and zeroes ``gap`` as if
it had fired, but no record is made and nothing is counted. The first trigger
of a block after reset is never close. TRIGGERS counts threshold triggers and
TAIL_TRIGGERS counts tail triggers.

The freeze rules decide whether the baselines of a block update:

* While RUN is set, a block is frozen when ``sum >= REARM_THRESH``, or when
  ``hold_left > 0`` (which then decrements). A strobe with
  ``sum >= REARM_THRESH`` loads ``hold_left`` with BASELINE_HOLD, so the first
  BASELINE_HOLD strobes below re-arm are frozen.
* ``freeze_len`` counts consecutive frozen strobes. A strobe that would make
  it exceed FREEZE_MAX sets ``lifted`` instead and updates the baselines.
* While ``lifted``, the baselines update on every strobe. The first strobe
  with ``sum < REARM_THRESH`` clears ``lifted``, ``hold_left`` and
  ``freeze_len``, and updates the baselines.
* While RUN is clear, nothing is frozen, and ``hold_left``, ``freeze_len``
  and ``lifted`` are zero.

Each accepted strobe writes every block's store word ``{D, C, B, A}``, each
sample as ``s - 2048`` in 12-bit two's complement, A in bits [11:0], at the
strobe's index. The write is made in the clock after the accepted strobe.

A trigger record holds the block, the sample index ``n`` of its strobe, the
coarse time ``now`` of the clock in which the strobe was accepted, the four
baselines used for that strobe's sum, and the ``tail`` and ``close`` flags.
Records go through a pending register per block and a picker that passes one
record per clock to the trigger queue, lowest block first. A trigger that finds
its block's pending register full is dropped and counted in QUEUE_OVF. The
ingest reports for every block the index through which all its trigger
decisions have reached the queue.

8.1.1 Dead strobes
^^^^^^^^^^^^^^^^^^

For live time (section 8.12), each block reports a dead amount for every
accepted strobe whose trigger decision sees RUN set. A strobe is dead for a
block when a pulse arriving at it would not become a single. With keep-first,
that is when a trigger at the strobe would be close. With reject-both, a
strobe is also dead when a trigger follows it within PILEUP_LEN - 1 strobes,
because that trigger would reject both. That look-back is settled at the
following trigger, which adds the strobes before it that were not yet dead.
Dead strobes are counted rather than live ones, so nothing loads at idle.
The decision of a strobe is made in the fourth clock after its accept clock,
with RUN as seen in that clock, and the amount reaches brg_live within 8
clocks of the accept clock.

With ``g`` the block's gap of rule 5 (incremented, before a trigger zeroes
it), ``P`` = PILEUP_LEN, and ``R`` the number of consecutive accepted strobes
up to and including this one whose decisions saw RUN set (saturating at 255),
the amount is ``keep + look``:

* ``keep = 1`` when ``g < P``, else 0,
* ``look = 0`` unless REJECT_BOTH is set and a trigger fires at this strobe,
* then, when ``g < P``, ``look = 1`` if the block's previous trigger was not
  close and ``g < R``, else 0,
* and when ``g >= P``, ``look = min(P - 1, g - P, R - 1)``.

The amount is 0 to PILEUP_LEN, and it is non-zero only within PILEUP_LEN
strobes of a trigger. A strobe accepted in the four clocks before the
measurement opens can be seen with RUN set, so it counts in ``R`` and can fall
in a look-back, although it lies before the measured span. A strobe whose decision sees RUN clear reports nothing
and sets ``R`` to 0. The look-back is exact for PILEUP_LEN up to 128. Above
that, a gap that has saturated at 255 can hide up to ``P - 128`` dead strobes
of a look-back.

8.2 Pulse engine
----------------

The sample store holds the last 512 words of each block in an even and an odd
bank (index bit 0 selects the bank, bits [8:1] the address). The eight blocks
share each bank word, 384 bits wide, with block b's 48-bit word in bits
48b+47 to 48b, so one write per strobe stores all eight blocks. A bank is
built from two 256 x 256 macros, blocks 0 to 3 in the first and 4 to 7 in the
second, and a read clocks only the macro that holds the block being served.
The engine never reads and writes one bank in one clock, and stalls for one
clock on each store write to a bank that it would read. The memory-based FIR, its
address generator walking the window from both ends and the pre-adder follow
the filter accelerator reference (sections 4.2.1 and 4.2.2). The two
single-port banks take the place of its dual-port sample memory (section 4.3),
and the first sample of each output is carried over from the previous one.

The trigger queue holds 16 records in order. A record that finds it full is
dropped and counted (QUEUE_OVF). A record frees its place in the queue when it
starts, or when it leaves the head as a pile-up or stale record. A record enters with status pile-up when
``tail`` or ``close`` is set. Under REJECT_BOTH, a ``close`` record also marks
as pile-up the record that the queue last took for the same block, if that
record is still in the queue and no record of the block has been dropped for a
full queue since. It does so also when it is itself dropped for a full queue.
A record older than the dropped one is not the close trigger's partner, so it
stays ok.

Records leave in order. A pile-up record leaves as soon as it reaches the head.
An ok record at the head with index ``n`` starts when both hold (16-bit
modular compares):

* the store has written index ``n + offset + N - 1``,
* the block's decided index has reached ``n + PILEUP_LEN - 1``,
* fewer than four ok records have started and not yet left.

At start, the record leaves as stale, with no MAC work, when

``last_written - (n + offset - m + 1) + ceil((service + 1) / 4) + 1 >= 512``

where ``last_written`` is the newest stored index and ``service`` is the
service time of section 10.1. It is also stale when its window starts before
the first sample written since reset. Non-ok records carry zero lane values.
STALE, PILEUP and PE_EVENTS count a record when it leaves the engine.

The kernel of block ``b`` is slot BLOCK_KERNEL[b]. Its descriptor gives type,
``m = LEN_M1 + 1``, offset, ``N`` (1, 2 or 4), shift and SUMH, and its
coefficients ``c[k] = COEF[slot * 32 + k]``. The expanded taps ``h[k]``,
``k = 0 .. m - 1``, are:

* general: ``h[k] = c[k]``,
* symmetric: ``h[k] = c[min(k, m - 1 - k)]``,
* antisymmetric: ``h[k] = c[k]`` for ``k < m - 1 - k``,
  ``h[k] = -c[m - 1 - k]`` for ``k > m - 1 - k``, and for odd ``m`` the centre
  tap ``h[(m - 1) / 2] = 0``.

The centre of an odd antisymmetric kernel is never read, so the coefficient
stored at its address is not used and SUMH of such a kernel is zero.
Coefficients at ``k >= m`` (general) or ``k >= ceil(m / 2)`` are not used.

For each lane and ``j = 0 .. N - 1``, with ``x`` the signed stored sample:

``acc_j = sum over k of h[k] * x[n + offset + j - k]``

The chosen output is the ``j`` with the largest ``acc_j(A) + acc_j(B) +
acc_j(C) + acc_j(D)``, the lowest ``j`` on a tie. Each lane of it is then
corrected with the 12.4 baseline ``bl`` of the trigger record:

``v = ((acc << 4) - (bl - 32768) * SUMH) >>> (4 + shift)``

and the lane value is ``v`` clamped to [0, 65535]. The eight bits below the
lane's floor are

``g = ((((acc << 4) - (bl - 32768) * SUMH) << 8) >>> (4 + shift)) mod 256``

so that ``v + g / 256`` is the corrected lane within 1/256 of a unit. Where
``4 + shift`` is less than 8 the low bits of ``g`` are 0 and ``g`` is exact. A
lane clamped to 0 (``v < 0``) or saturated (``v > 65535``) has ``g = 0``, while
a lane of exactly 0 or 65535 keeps its bits. The fraction sum ``G`` is the sum
of ``g`` over the four lanes (10 bits). The result record holds the status,
the block, the trigger's coarse time, the four lane values and ``G``; a record
that is not ok has ``G = 0``. Records leave in queue order, at most one per
clock.

8.3 Anger arithmetic
--------------------

With the four lane values A, B, C and D:

* ``S = A + B + C + D`` (18 bits),
  ``NX = (B + D) - (A + C)``, ``NY = (A + B) - (C + D)`` (19 bits signed).
* If ``S = 0``: ``ix = iy = 32``, the sum-zero flag is set and SUM_ZERO
  counts.
* Otherwise ``lz`` is the number of leading zeros of S in 18 bits,
  ``mn = S << lz`` (bit 17 set), ``i = mn[16:9]`` and ``r0 = SEED[i]`` with
  ``SEED[i] = round(2^24 / (256 + i + 0.5))`` (16 bits, a generated
  constant table).
* ``p = (mn * r0) >> 17``, ``e = 2^17 - p``,
  ``r1 = min((r0 * e) >> 16, 65535)``.
* ``qx = (NX * r1) >>> (28 - lz)`` (floor), ``ix = clamp(qx + 32, 0, 63)``,
  and likewise ``iy`` from ``NY``.
* ``crystal = POSMAP[block * 4096 + iy * 64 + ix][7:0]`` and
  ``layer = POSMAP[block * 4096 + iy * 64 + ix][8]``.

The fraction sum ``G`` of section 8.2 passes through unchanged with S.
Non-ok records pass with no arithmetic and with crystal and layer 0, and S and
``G`` 0. Every record leaves the unit 11 clocks after it enters.

8.4 Energy
----------

``E = min((S * GAIN[layer * 2048 + block * 256 + crystal]) >> 14, 65535)``.
An ok event
passes when ``E_LOW <= E <= E_HIGH``. While CTRL.ICS_EN is set, an ok event
with ``ICS_E_LOW <= E < E_LOW`` and ``E <= E_HIGH`` passes as well, marked as a partial (section
8.7.1). Every other ok event becomes an energy-reject record (ENERGY_REJECT),
including ``E < ICS_E_LOW`` and ``E > E_HIGH``. E_LOW, E_HIGH, ICS_E_LOW and
ICS_EN are sampled in the clock in which the record's energy is classified,
the last clock before the record leaves the unit, so a change acts on the
records classified from the next clock. Every record leaves the unit 5 clocks after it
enters.

Every record that was ok when it entered carries on to brg_match the walk
sum ``S256 = 256 * S + G + 2`` (26 bits), the Anger sum in 1/256 of a unit
(section 8.6.1); other records carry 0. ``G`` lies within 4 x 255 of
256 times the sum of the four lanes' fractions, and the 2 centres the four
floors, so ``S256 / 256`` lies within 1/128 of a unit of the exact sum of the
four corrected lanes. E, the position, the window and the histograms use S
and do not change.

The flood histogram adds one to bin ``iy * 64 + ix`` for every event of
FLOOD_BLOCK that was ok before the window and, when FLOOD_WINDOW_ONLY is set,
passed it as a full event; a partial counts as outside the window. Spectrum ``i`` adds one to bin ``min(E >> SPEC_SHIFT, 127)`` for
every event (ok or energy reject) whose local crystal index equals
SPEC_SEL[i].CRYSTAL and whose layer equals SPEC_SEL[i].LAYER, with
SPEC_SEL[i].EN set, the lowest such ``i`` only. Bins
saturate at 65535. Each histogram has an 8-entry update FIFO, and an update
that finds it full is dropped and counted (HIST_DROP). This affects the
histogram only. Bins ``2k`` and ``2k + 1`` share one memory word. An update
reads its word and writes it in the next clock. An update of either bin of the
word last written skips the read, so a burst on one word drains at one update
per clock.

FLOOD_CLEAR and SPEC_CLEAR zero their histogram in one pass of 2048 clocks, one
word per clock, during which the unit is not idle. A histogram update that
arrives while a clear pass runs is dropped and counted in HIST_DROP.

8.5 TDC
-------

An accepted word with block ``b``, code ``c`` and coarse ``hc`` gives the hit
coarse time ``t = {now[43:22], hc}``, less 2^22 when ``hc > now[21:0]``, with
``now`` of the accept clock, and the fraction ``FINE[b * 128 + c]``, 16 bits
in 1/65536 of a period, which the hit carries to brg_match.
TDC_HITS counts accepted words. The hit leaves the TDC three clocks after the
clock of its word.

While CD_MODE and RUN are set, accepted words of CD_BLOCK add one to bin
``code`` of a 128-bin, 24-bit code-density histogram until the total reaches
2^CD_LOG2. CD_DONE is then set and counting stops. A bin saturates at
2^24 - 1. The hits are also processed normally. Reset and CD_CLEAR zero the
bins, the total and CD_DONE. CD_BUILD writes, in one pass of 128 clocks, for
``c = 0 .. 127``:

``FINE[CD_BLOCK * 128 + c] = min(65535, round((2 * sum over k < c of bin[k] + bin[c]) * 2^15 / 2^CD_LOG2))``

the centre of bin ``c`` in 1/65536 of a period. For CD_LOG2 up to 15 the value
is exact: ``(2 * sum + bin[c]) << (15 - CD_LOG2)``. For CD_LOG2 above 15 it is
``(2 * sum + bin[c] + 2^(CD_LOG2 - 16)) >> (CD_LOG2 - 15)``, rounding half
up. CD_LOG2 takes 12 to 24; a value below 12 is used as 12 and one above 24 as
24.

8.6 Match
---------

Each block has a FIFO of 8 hits in arrival order. A hit that finds it full
pushes out the oldest hit, which is a TDC orphan. For a record of block ``b``
with trigger coarse time ``ta`` and a hit with coarse time ``th``, let
``r = (ta - th) - MATCH_OFFSET`` (44-bit modular, signed). The hit is in the
window when ``|r| <= MATCH_TOL`` and too old when ``r > MATCH_TOL``.

A record passes a compare stage and then the join. It sees every hit of its
block that reaches the matcher up to two clocks after the record arrives. At
the join:

1. every too-old hit at the front of the FIFO that the record sees is removed
   as a TDC orphan, up to all 8,
2. the hit then at the front is consumed if it is in the window,
3. otherwise no hit is consumed, and an ok record is an ADC orphan
   (ADC_ORPHAN).

A partial is an ok record: it is matched, timestamped and counted in SINGLES
like a full event, and it reaches the sorter with its partial flag.

Only the front hit is a candidate. A non-ok record consumes a hit in the same
way and is then dropped with no further count. The hits of a block leave the
TDC in time order when its TDC words arrive in time order, and for such
traffic the rule gives the same result as taking the first hit in the window
among the first four. The TDC must therefore send each block's words in time
order. Otherwise good hits can end as TDC orphans and their events as ADC
orphans, which are counted.

In every clock in which no record of block ``b`` is at the join, the front hit
of block ``b`` is removed as a TDC orphan when ``now - th > HIT_TIMEOUT``, or
when it is too old for the latest record of block ``b`` to reach the compare
stage. That record's bound is kept after the record passes, and is dropped one
clock after the block's FIFO becomes empty. HIT_TIMEOUT must exceed the
trigger-to-match latency (section 10.3). These rules assume that MATCH_OFFSET
and MATCH_TOL do not change while RUN is set.

A matched ok event gives a single:

* timestamp ``T = ({th, FINE16} - 16 * SKEW[layer * 2048 + block * 256 + crystal] - WALK16 + 8) >> 4``,
  computed 60-bit modular and kept as 56 bits, where ``FINE16`` is the hit's
  16-bit fraction and ``WALK16`` the time-walk correction of section 8.6.1 in
  sixteenths of an LSB with WALK_EN set, and 0 with it clear. The timestamp is
  thus rounded once, half up, to 1/4096 of a period. With WALK_EN clear
  ``T = {th, 0} + ((FINE16 + 8) >> 4) - SKEW``,
* crystal address ``{SECTOR_ID, block, crystal}`` and its layer,
* energy E.

8.6.1 Time-walk correction
^^^^^^^^^^^^^^^^^^^^^^^^^^

The TDC hit of a block comes from a leading-edge discriminator on the block's
summed signal, so a small pulse gives a later hit than a large one that starts
at the same instant. With WALK_EN set, brg_match corrects this walk per block
from the event's walk sum ``S256`` (section 8.4), the Anger sum in 1/256 of a
unit, which brg_energy passes on with every record.

Each block ``b`` has a descriptor, WALK_BASE (18 bits, unsigned, in units of
S) and WALK_SHIFT (``s``, 0 to 15), and 16 segment words, each a start value
``W[k]`` and a rise ``D[k]``, 16-bit signed in fraction units (the SKEW
format), all in table 10, WALK (section 9.1). Segment ``k`` covers
``2^s`` units of S. With ``u = S256 - 256 * WALK_BASE`` taken as a signed
number:

* ``k = clamp(u >> (s + 8), 0, 15)``, the segment,
* ``f = u mod 2^(s + 8)`` when ``0 <= u >> (s + 8) <= 15``; ``f = 0`` when
  ``u < 0`` (below the first segment); ``f = 2^(s + 8) - 1`` when
  ``u >> (s + 8) > 15`` (past the last),
* ``WALK16 = sat20(16 * W[k] + floor((D[k] * f + 2^(s + 3)) / 2^(s + 4)))``,
  the correction in sixteenths of an LSB: the quotient rounds half up (an
  arithmetic shift of the 39-bit signed product plus its half), and ``sat20``
  limits the sum to -2^19 to 2^19 - 1.

The single's timestamp is ``({th, FINE16} - 16 * SKEW - WALK16 + 8) >> 4``
(section 8.6), so a positive correction makes the single earlier, and the only
rounding of the time is the final one. WALK16 moves a time by at most 8
periods, as SKEW can, and the two together by at most 16, which the front-end
latency bound of section 10.3 absorbs. Software keeps a curve continuous by
loading ``W[k+1] = W[k] + D[k]``. When the curve is continuous and its end
``W[15] + D[15]`` lies within -32768 to 32767, the saturation never acts.

Accuracy. Against an exact evaluation of the same piecewise-linear curve at
the exact sum of the four corrected lanes, a timestamp with WALK_EN set
differs by at most

``1/2 + 1/16 + 1/32 + R / 128`` LSB

where 1/2 is the final rounding, 1/16 the fine table (loaded within 1/16 LSB
of the calibrated fraction), 1/32 the rounding of WALK16, and ``R`` the
segment's rise in LSB per unit of S (``|D[k]| / 2^s``), which turns the walk
sum's 1/128 of a unit into time. The bound holds on three conditions: the
curve is continuous (``W[k+1] = W[k] + D[k]``), its end ``W[15] + D[15]`` lies
within the 16-bit range, and no segment rises more than 48
LSB per unit of S (``|D[k]| <= 48 * 2^s``), which keeps the bound under 0.97
LSB. Below WALK_BASE the exact curve is taken as ``W[0]``, and past the last
segment as its value at ``f = 2^(s + 8) - 1``, 1/256 of a unit before the end
of segment 15, as the block holds it. A table with a step between segments can
differ by the step near a segment edge. With WALK_EN clear the bound is 9/16
LSB.

A fine table loaded as ``16 * round(x)`` plus the residual
``round(16 * (x - round(x)))`` limited to -8 to 7, where ``x`` is the
calibrated fraction in 1/4096 of a period, instead of ``round(16 * x)``, keeps
every timestamp with WALK_EN clear equal to the release 1.7 value of
``round(x)``. TOF (section 8.9) floors half the difference of two timestamps,
so with WALK_EN set its error can exceed 1 LSB by a few hundredths where both
corrections round near their limits in opposite directions.

With WALK_EN clear, every timestamp is ``{th, 0} + ((FINE16 + 8) >> 4) -
SKEW``. The SKEW term loads for every matched event, and WALK16 enters it as 0
for any record that is not an ok record with WALK_EN set, so no register of
the walk stages reaches a timestamp with WALK_EN clear. The walk registers of
brg_match load only with ok records while WALK_EN is set.

Partials are corrected by their own ``S`` like any single, so the recovery
window of section 8.7.1 compares corrected times. The match window of section
8.6 uses the strobe time and the hit's coarse count, before either correction,
so matching does not depend on WALK_EN or the table.

WALK_EN and the table change only while STATUS.IDLE is set (sections 6.4 and
9.2), so every single of a run is corrected in the same way. The format word of
each RUN rise carries WALK_EN in bit 54 (section 8.13.5). Remote singles arrive
already corrected by their own instance, and a pair of a corrected and an
uncorrected single has a TOF that is neither. Every instance of a scanner must
therefore use the same WALK_EN, as all share the time base; the link carries
no mark of the setting.

8.7 Sorter
----------

The sorter holds up to 32 singles in timestamp order, equal times in arrival
order, and takes one insert and one release per clock. With ``L`` =
SORT_LATENCY, the oldest entry is due when its time is at or below
``(now - L) << 12``, and it is released one or two clocks after the first
clock in which it is due. When the buffer holds 32 entries and a single
arrives, the oldest of the held entries and the new one is released in that
clock and counted (SORT_EARLY) unless it had been due for two clocks, when its
own release would have come in that clock anyway.

A single older than the last beat the sorter has emitted, including a beat
emitted in the same clock, is late, dropped and counted (SORT_LATE). A single
equal to the last beat is not late.

When no beat has left for WM_INTERVAL clocks, the sorter emits the watermark
``max(last, min((now - L) << 12, oldest held))``, or without a valid last beat
``min((now - L) << 12, oldest held)``, but only when it is later than the last
beat. Otherwise none is sent and the count starts again. The oldest held term
is omitted when the buffer is empty. The watermark leaves two clocks after the
count runs out, also when a single has left in between. Reset and a time load
clear the last beat, and a time load starts the count. While RUN is clear
after a time load no watermark is sent, and the count runs on from the load
when RUN rises.

While RUN is clear, watermarks go on until one has passed the time of the last
released single by 1056 periods (``(2^10 + 32) << 12``), and then the sorter
sends none, so the block can settle to STATUS.IDLE. UNIT_IDLE[6] stays clear
until the last of them has left. The limit covers the widest delayed window
(DELAY_OFFSET plus WINDOW) with a margin. When RUN rises after the watermarks
have stopped, the WM_INTERVAL count starts at the rise.

8.7.1 Scatter recovery
^^^^^^^^^^^^^^^^^^^^^^

A photon that scatters in one block and is absorbed in an adjacent block gives
two events below the energy window whose energies add to the photopeak. With
CTRL.ICS_EN set, such events enter the sorter as partials (section 8.4), and
the sorter joins two of them into one recovered single at its release. The
partial flag travels from brg_energy through brg_match into the sorter and
never leaves it: no link beat, merged beat or list-mode word carries it.

Every entry of the sorter is a single or a partial. The rule below is applied
in each clock in which the sorter releases an entry that is a partial, whether
it is due or released early from a full buffer. Call that entry the opener,
at time ``t1`` with energy ``E1``, and the entry behind it among the entries
held at the start of the release clock the candidate, at ``t2`` with ``E2``. A
single arriving in that clock is never the candidate, even when its time lies
between them. The two are joined when all of these hold:

* the candidate exists and is a partial,
* their blocks (crystal address bits [10:8]) are adjacent in ICS_ADJ
  (section 6.2), which excludes two partials of one block,
* ``t2 - t1 <= ICS_WINDOW * 4096``, the 56-bit difference at full fraction
  resolution (``t2`` is never below ``t1``, as the buffer is in time order),
* ``E_LOW <= E1 + E2 <= E_HIGH``, the sum taken on 17 bits.

A joined pair leaves as one recovered single in the release clock: time
``t1``, energy ``E1 + E2``, and the crystal address and layer of the partial
with the larger energy, the opener's on equal energies. Both entries leave the
buffer, and ICS_RECOVERED counts one. From then on the recovered single is an
ordinary single. Otherwise the opener is dropped and counted in ICS_UNPAIRED,
and the candidate stays to be handled by its own rule when its turn comes. The
candidate is never joined with the entry before the opener. Three partials in
a row are therefore decided pairwise from the oldest: the first two join if
they can, and the third is then the opener of its own release.

Every release puts a beat out unless the stream already stands at the released
time, so partials never silence the stream. A
dropped opener is replaced by a watermark at ``t1`` when ``t1`` is later than
the last beat or there is no valid last beat, and otherwise by no beat. The
WM_INTERVAL count restarts whenever a beat leaves, as before. A watermark that
falls due in a clock with a release is not sent, also when that release is a
partial dropped without a beat. A recovered
single leaves at ``t1``, which is at or after the last beat, so the output
stays in order.

The pair check of the two oldest entries is registered. It is reloaded only in
the clock after the two oldest entries change (an insert at place 0 or 1, or a
release), and it is valid from the clock after that. A due partial at the head
waits while the check is not valid, so it is released one to three clocks after
the first clock in which it is due, and one clock later for each further change
of the two oldest entries while it waits. A head that is a single never waits.
Nothing in the join loads while the buffer is empty.

A release forced by a full buffer (SORT_EARLY) cannot wait. In two cases of it the pair check is not ready, and the partial
that leaves is dropped as unpaired (ICS_UNPAIRED) with the watermark rule
above: when the arriving single is older than every held entry and is itself a
partial, and when the held head is a partial whose two oldest entries changed
in the previous clock, which needs singles arriving on consecutive clocks at a
full buffer. A full buffer is an overload that SORT_EARLY counts, and the
recovery makes no promise under it.

The sorter treats each entry by its own flag, whatever ICS_EN says. ICS_EN
acts only on the marking in brg_energy, so clearing it while running lets the
partials already in flight end as recovered or unpaired, and no partial ever
leaves as an ordinary single. ICS_WINDOW, ICS_ADJ, E_LOW and E_HIGH are read
by the check when it is reloaded, and software changes them only while
STATUS.IDLE is set.

A partner reaches the sorter before its opener is due when SORT_LATENCY
exceeds, by at least ICS_WINDOW periods, the time from a single's timestamp to
its arrival at the sorter. That time is the latency of section 10.3 plus
MATCH_OFFSET, MATCH_TOL and the largest SKEW, since the timestamp is the hit
time less SKEW. Keeping within it is the rule for running with ICS_EN set. A
partner that arrives after its opener was released is handled as any other entry: it
is late when it is older than the last beat, and otherwise it becomes an
opener of its own.

Reset clears the sorter, and partials in it end with no count, as do all
counters. A time-base load is accepted only while STATUS.IDLE is set, when the
sorter is empty, so no partial is in flight. While RUN is clear the sorter
releases its entries by the same rule.

8.8 Exchange and merge
----------------------

Every beat that the sorter emits goes in the same clock to the export FIFO (8
entries) and to the local merge FIFO (32 entries), and neither can stall it.
The beat shown on ``m_exp_tdata`` sits in an output register beside the export
FIFO, so up to nine export beats are held while the link is stalled.
Both FIFOs handle a full state in the same way:

* a single is dropped and counted (EXPORT_DROP or LOCAL_OVF),
* a watermark is held in a one-entry pending register, which a newer watermark
  overwrites. The pending watermark enters the FIFO when there is room, and is
  discarded when a single enters first, since that single implies it.

Each import has a 16-entry FIFO (section 3.6). The merge has nine inputs,
local (index 0) and imports 0 to 7 (index 1 to 8). Each input has a two-entry
leaf that prefetches from its FIFO. A watermark at the head of a leaf is
consumed at once. Every input keeps the time of the last beat taken from it
(``last``, with a valid flag). Its frontier is the time of its head single if
it has one, otherwise ``last``.

The merge state is listed below.

==============  ============================================================
State           Meaning
==============  ============================================================
last[i]         time of the last beat taken from input ``i``, with valid flag
stale[i]        import ``i`` is out of the merge
since_start[i]  periods since RUN rose, EN was set or a time load, for import ``i``
out             merge output time ``M``, the time of the last emitted beat, with valid flag
==============  ============================================================

The members of the merge are the local input and every enabled import that is
not stale. The merge repeats a two-clock cycle:

1. Select. Each member presents its frontier, its frontier valid flag and
   whether its head is a single. The first tree level picks the least of
   each group of three inputs (0 to 2, 3 to 5, 6 to 8) and registers it.
2. Emit. The second level picks the least of the three. A member with an
   invalid frontier counts as least, and then nothing moves. If the winner had
   a single at select, that single is emitted and popped. Otherwise its
   frontier is emitted as a watermark if it is later than ``M`` (or ``M`` is
   invalid). ``M`` takes the emitted time.

Ties go to the lower input index, also when the lower input's frontier comes
from a watermark. A single at time ``w`` on a higher input therefore waits
until the lower input passes ``w`` with its next beat or is marked stale. The
emit clock acts on what was registered at select, even if the winner's head
changed in between, because a newly arrived single may be later than another
member's frontier.

A beat is checked in the clock in which it reaches the head of its leaf. A
beat older than the input's ``last``, or an import beat older than ``M``, is
dropped and counted (IMPORT_ORDER). A watermark that passes is consumed into
``last``. A single that passes sets the frontier from the next clock. A stale
import's head single is dropped in the same way as soon as ``M`` passes it.
Every import is checked against ``M``, because ``M`` moves on while an import
is out of the tree (RUN clear, EN clear or stale). When RUN is cleared and set
again while singles are still in flight on an import, those that arrive after
RUN rises and are older than ``M`` are therefore dropped and counted in
IMPORT_ORDER.

Membership changes as follows for each enabled import:

* In any clock, a member is marked stale when it is starved (no head single
  and no beat in its leaf, FIFO or input register) and its frontier is valid
  and below ``(now - L - STALE_LIMIT) << 12``, or when its frontier is invalid
  and ``since_start`` exceeds STALE_LIMIT. Marking sets STATUS.IMPORT_STALE[i]
  and counts IMPORT_STALE once. STATUS shows the mark one to six clocks after
  the first clock in which the condition holds.
* In a clock without an emit, a stale import rejoins when its frontier is
  valid, not behind as defined above, and not below ``M``. No emit moves ``M``
  in that clock, so a rejoined input never brings the merge output back. The
  rejoin comes at most one clock after the frontier reaches ``M``, and the
  input takes part from the next select clock.

An import single carries IMPORT_CFG[i].OWNED to the comparators.

While RUN is clear, enabled imports are drained and discarded
(IMPORT_DISCARD), are not members, and their ``last`` is invalid. A beat
accepted with RUN set (section 3.6) enters the import FIFO even when RUN is
clear by the time it reaches the FIFO, and is then drained with the rest. RUN
rising, EN being set and a time load restart ``since_start``. The merge emits
at most one beat per two clocks.

8.9 Coincidence
---------------

Both comparators work the same way on their own stream. The prompt comparator
takes the merged stream. The delayed comparator (DELAYED_EN) takes the
import singles as they are and the local singles with DELAY_OFFSET << 12
added, through a 32-entry delay FIFO and a two-input ordered merge, equal
times local first. The import singles wait for the merge in a 16-entry
queue. A single that finds the delay FIFO or the import queue full is dropped
and counted (DELAY_DROP) on the delayed path only. A local single leaves the
delay FIFO at most four clocks after the clock in which a merged beat at or
past its shifted time reaches brg_coinc, plus two clocks for each single that
the delayed merge takes ahead of it (import singles of an earlier time and the
local singles ahead of it in the FIFO). A single that reaches brg_coinc in the
clock in which an entry leaves, or later, finds that place free. Clearing DELAYED_EN
flushes the delayed path, as described at the end of this section.

Beats reach each comparator at least two clocks apart, as the merge emits at
most one beat per two clocks, and the comparators rely on this spacing.

A single that arrives with no group open opens one at ``t_open``, its own
time. A later single joins when ``t - t_open < WINDOW * 4096``. A single at or
beyond that bound, or a watermark with ``w >= t_open + WINDOW * 4096``, closes
the group, and the single then opens the next one. The window never extends.
A group holds 16 members. The 17th and later members are counted as group
overflow by origin (P_OVF_LOCAL or P_OVF_IMPORT), which is their only
outcome.

A pair of members is valid when exactly one is local and
``FAN[(sector_other - SECTOR_ID) mod 16]`` is set, ``sector_other`` being
bits [14:11] of the import member's crystal. The group is resolved as it
arrives. When member ``j`` arrives, let ``i`` be the earliest held member with
a valid pair ``(i, j)``. If no pair is held, or ``i`` is earlier than the held
winner, ``(i, j)`` becomes the held pair. The winner is thus the earliest
member that has a valid partner, and the partner is its earliest valid
partner.

At close:

* if a pair is held and its import member came through an owned import, the
  pair is emitted (P_PAIRS), otherwise it is counted as formed elsewhere
  (P_ELSEWHERE),
* every other member is a multiple (P_MULT_LOCAL or P_MULT_IMPORT),
* a group without a valid pair counts every member as unpaired
  (P_UNPAIRED_LOCAL or P_UNPAIRED_IMPORT).

For an emitted pair, A is the member with the lower crystal address (the local
member when the two are equal), ``TOF = (t_A - t_B) >>> 1`` as 16 bits signed,
and the pair time is ``t_open``. Each member keeps its own layer, a remote
single the layer its sender put in the link beat. Each comparator writes a pair before the
watermark that closed its group, and passes list mode its stream watermark,
held down to ``t_open`` while a group is open. The delayed comparator uses the
shifted local time for its window and TOF.

The delayed path holds every single between the merge output and the outcome
of its delayed group. The places that hold singles are listed below.

=============================  ========  ==================================================
Place                          Singles   Content
=============================  ========  ==================================================
input register                 1         merged single taken in the last clock
delay FIFO                     32        local singles with the shifted time
import queue                   16        import singles
delayed merge output register  1         single on its way to the comparator
comparator input stages        1         single before its membership decision
open group                     16        members held until the group closes
=============================  ========  ==================================================

A single enters the delayed path when the merge emits it in a clock in which
the path runs. The path runs while DELAYED_EN is set and no flush count is
left (below). Because beats are at least two clocks apart, at most three
singles are in flight at once, so the path holds at most 67 singles.

Clock F is the first clock after the access phase of a write that clears
DELAYED_EN, the first clock in which the comparator sees it clear. In clock F,
every single held on the delayed path is discarded, and a join, overflow or
close that the delayed comparator would decide in clock F is not made. A pair
or a count decided before clock F is kept, so a pair whose group closed in the
clock before F is still written. Each discarded single, whether it sat in the
delay FIFO, in the import queue, in flight or in the open group, is counted
once in DELAY_FLUSH and in no other counter. A single that would have been
dropped in clock F for a full FIFO counts in DELAY_FLUSH, not in DELAY_DROP.

DELAY_FLUSH takes at most 31 per clock, the first part at the end of clock
F + 2, so a flush of 67 singles is added over three clocks. COUNTER[50] holds
the whole count from clock F + 5 on, and STATUS.IDLE and UNIT_IDLE[8] stay
clear until the count is complete. The path restarts when DELAYED_EN is set
and the count is complete, which is at the latest clock F + 4. A write that
sets DELAYED_EN again before then takes effect at that clock, and singles that
the merge emits before it do not enter the delayed path. A time load also
empties the path, but is accepted only while STATUS.IDLE is set, when the path
holds nothing.

8.10 List mode
--------------

A coincidence word is made for every emitted pair, in the format latched at
the last RUN rise (section 5.2). The output FIFO holds 64
words. A word that finds it full is dropped and counted by kind, and one drop
tag follows as soon as there is room. Drop tags are never dropped.

With TAG_EN set and TAG_INTERVAL non-zero, time tags fall due at
``T0 + k * TAG_INTERVAL``, ``k = 1, 2, ...``, where ``T0`` is ``now`` of the
first clock in which the units see TAG_EN set (the clock after the access phase
of the write) or at the last time load. No tag time is skipped, and the next
deadline is armed when a tag is written. TIME_TAGS counts each tag as it falls
due. A gating tag has the time of its edge. A time or gating tag with time T
is written once the prompt watermark, or the time of a prompt pair that
arrives, is at or beyond ``T << 12``, and before that pair. A prompt pair at or
beyond the armed tag time waits for that tag, and so does a gating tag, so the
order also holds when several tags fall due in turn. In the clock of a prompt pair the prompt
watermark is at most that pair's time, and the watermark that closed its group
follows in a later clock. Every prompt word before the tag is thus earlier than T and
every prompt word after it is not. One tag of each kind is held. A gating
edge that finds one held is dropped and counted (LM_DROP_TAG), and GATE_TAGS
counts every enabled edge, dropped or not. When both are due at the same T,
the time tag goes first. A time load discards both held tags, and clearing
TAG_EN discards a held time tag.

A write of a new non-zero TAG_INTERVAL leaves the armed deadline in place and
spaces the deadlines after it. Writing TAG_INTERVAL to zero disarms the
deadline but keeps a held time tag, which is still written. Once TAG_INTERVAL
is non-zero again and no time tag is held, the next deadline is armed at
``now + TAG_INTERVAL``, with ``now`` of the first clock in which the units see
the new value, as when TAG_EN is set.

A deadline reached in the clock of a write of TAG_EN or TAG_INTERVAL, or of a
time load, falls due and is counted before the write or load takes effect, so
a time load or a clear of TAG_EN in that clock discards the tag. A time load
in the clock in which a held tag is written does not take it back. No tag is
held from the clock after the held tag is written, or in compressed mode after
its marker enters the packer's queue.

A snapshot (CMD.SNAPSHOT, or every SNAP_INTERVAL periods from the time
SNAP_PERIODIC was set while SNAP_PERIODIC and a non-zero SNAP_INTERVAL) latches
every counter in one clock, with the values held before that clock's increments
and clear, and writes the 64 words at one word per two clocks, so a snapshot
takes 128 clocks. The latch falls in the clock in which the command takes
effect or the deadline falls due. A request while a snapshot is being written
is held and latches in the clock after the last word of that snapshot, and
further requests merge into it.

The counts of STROBE_ERR, TDC_HITS and TDC_DISCARD (indices 2, 11 and 12) and
of brg_lm (indices 42 to 49 and 56 to 58) are added in the clock after their
event (for SNAPSHOTS, the latch). For these counts, an event in the clock
before a CNT_CLEAR takes effect or a snapshot latches is therefore counted in
the next interval, and no event is lost or counted twice. A snapshot latched
in the clock after a time tag falls due, for example, does not hold that tag
in TIME_TAGS.

Delayed words, snapshot words and drop tags are not ordered against prompt
words or tags.

Live-time words (section 8.12) wait in a 4-word staging FIFO, which brg_live
fills through a handshake. A live word enters the output FIFO only in a clock
in which the output FIFO holds fewer than 32 words and no other word is
written, so drop tags, prompt words, tags, delayed words and snapshot words
all go first and live words never fill more than half of the output FIFO.
While the other words alone stay within 32 entries, none of them is lost to a
sweep. While the consumer stalls, they find as few as 32 free entries and can
be dropped earlier than without a sweep. Past a sweep's deadline and until
that sweep has ended, a drop tag waits in every clock in which the staging
FIFO holds a word. The output FIFO
therefore drains below half full once the consumer takes words again, the
rest of the sweep keeps moving, and the live words dropped meanwhile are
counted in one drop tag. A sweep ends within a few thousand clocks of its
deadline, so the tag waits no longer than that. Live words are not ordered
against any other kind. A live word that brg_live drops at a sweep's
deadline is counted in LM_DROP_LIVE and in the next drop tag, and sets
IRQ_STATUS.LM_DROP. Once in the staging FIFO, a live word is never dropped.

8.11 Time base
--------------

``now`` resets to 0 and counts every clock. A load (section 3.4 and CMD) is
accepted only while STATUS.IDLE is set. A load and a ``time_sync`` edge in one
clock make one load.

8.12 Live time
--------------

Every crystal of a block shares the block's Anger channels and pulse path, so
a photon in any of them is lost in the same dead intervals, and the live time
of a crystal is the live time of its block. brg_live measures, over frames
aligned to the time base, the dead strobes of each block and the number of
local singles of each crystal, and writes both to list mode when a frame ends.
Software divides a crystal's count by its block's live time to get the
crystal's live-time-corrected singles rate.

8.12.1 Frames
^^^^^^^^^^^^^

A frame is ``F = 2^LT_LOG2`` periods long and aligned to the time base, so
frame ``k`` holds the coarse times ``k * F`` to ``(k + 1) * F - 1``, and its
parity is bit 0 of ``k``. LT_LOG2 is used clamped to 18 to 30. Every instance
shares the time base, so the frames of all sectors line up.

A measurement opens in the first clock in which brg_live sees RUN set, when
CTRL.LT_EN is set in that clock and the unit is idle. LT_EN and LT_LOG2 are
taken in the clock of the RUN rise, also when the opening waits, and hold for
the whole measurement, so a write of either while RUN is set acts at a later
RUN rise. When the unit is not idle at the
RUN rise (a sweep or the clearing pass runs), the measurement opens in the
first clock in which it is idle while RUN is still set. It is given up in
the clock in which RUN falls, if it has not opened by then, and local singles
arriving from that clock on are not counted. The frame that holds ``now`` of the opening clock is the first open
frame.

The open frame ``k`` ends when a beat of the merged stream (single or
watermark, of any origin) arrives with a time at or past ``(k + 1) * F << 12``.
Frame ``k + 1`` then opens in the same clock, if RUN is set or RUN was set in
some clock with ``now`` at or past ``(k + 1) * F``, and the beat is handled in
it. Otherwise no frame is open for the rest of the measurement. One beat ends
at most one frame.

The measurement closes in the first clock in which RUN is clear, units 0 to 7
are idle and brg_live holds no merged beat. This is the drained stream: no
merged beat can follow until RUN rises again. An open frame ends in that clock
with the stop flag. When RUN was set in some clock with ``now`` at or past
that frame's end, it ends without the stop flag, as a beat at its end would
end it, and the next frame opens in the same clock and ends in the following
one with the stop flag, so that the span and dead strobes after the boundary
get a record of their own. That frame holds no singles.
A RUN rise while the measurement is still open continues it with its own
LT_LOG2, and if no frame is open then, the frame that holds ``now`` opens, or
the frame after the last one that ended, if that is later.

The merged stream trails ``now`` by at most SORT_LATENCY plus STALE_LIMIT
(131,070 periods at most), which is below the shortest frame, and no local
timestamp is more than 8 periods ahead of ``now``. A frame therefore ends at
the earliest 8 clocks before ``now`` reaches its end, and at most two frames
hold counts at any time: the open frame and the frame being swept.

8.12.2 Singles
^^^^^^^^^^^^^^

Each local single of the merged stream (origin 0) that arrives while a frame
is open adds one to the count of its local crystal index ``block * 256 +
crystal`` in the open frame's parity. The two layers of a crystal share one
count. A local single that arrives while the measurement is open and no frame
is open, or while the measurement waits to open, or that finds the crystal
FIFO full, is counted in LT_DROP instead. With no measurement open and none
waiting, local singles are not counted at all.

The counts sit in one 2048 x 39 RAM, one word per crystal, with the count of
even frames in bits [18:0] and of odd frames in [37:19]. Bit 38 is zero. A
count saturates at ``2^19 - 1``. A single enters a 4-entry FIFO of crystal and
parity, which drains at one read-modify-write of the RAM per two clocks, with
forwarding between two operations on one word. The merge emits at most one
beat per two clocks, so the FIFO never fills under any traffic. A dirty bit
for each group of 32 words and each parity, set by an increment, marks the
groups that hold a non-zero count.

A recovered scatter single (section 8.7.1) is counted once, at its own crystal,
and corrected by its own block's live time, although it needed the partner
block to be live as well. This is a limit of the method, and the bias is about
3% for edge crystals at rated load with reject-both. Recovered singles are a
small share, and ICS_RECOVERED gives their number.

8.12.3 Dead strobes and span
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

brg_adc_ingest reports for every accepted strobe and block a dead amount of 0
to PILEUP_LEN strobes (section 8.1.1), with the strobe's coarse time (``now``
of its accept clock). brg_live adds a non-zero amount to the 29-bit dead
count of the block in the parity of the frame that holds that time, when a
measurement is open and the time is at or after ``now`` of the opening clock.
A dead amount is thus counted in the frame of the strobe that reports it, also
when part of it lies before that frame's start. A dead count cannot overflow,
since a frame holds at most ``2^28`` strobes.

The span of a frame is the number of clocks with ``now`` inside the frame in
which brg_live saw RUN set while the measurement was open. With strobes every
four clocks, the live strobes of a block in a frame are ``span / 4 - dead``.
A frame that RUN covers whole has a span of ``F``.

8.12.4 Sweep
^^^^^^^^^^^^

A frame that ends is swept. The sweep first reads and zeroes the frame's eight
dead counts and its span. It then reads each word of the groups that are dirty
in the frame's parity, in address order, writes a pair word for each pair of
crystals ``2i`` and ``2i + 1`` of which either count in that parity is
non-zero, and writes back every word whose count in that parity is non-zero
with that count zeroed. The other parity's count of the same word keeps
counting the singles of the next frame. Clean groups are neither read nor
written, so a frame without singles does not access the RAM. Increments take
the RAM before the sweep. Sweeps run one at a time in the order in which
their frames ended, and a frame that ends while another frame's sweep runs
waits for it. brg_live holds two frame ends, the sweep that runs and one that
waits, and a third would be lost without a count. It cannot occur, because the
merged stream trails ``now`` by less than a frame at every LT_LOG2 in use
(section 8.12.1). The sweep of a frame that a beat ended starts no earlier than
the clock in which ``now`` reaches ``(k + 1) * F + 16``, so that the frame's
last dead amounts and its span are in, since a local timestamp can be up to 8
periods ahead of ``now``. A frame that the drain ended with the stop flag is
swept as soon as the crystal FIFO is empty and the sweeps before it have
ended, because its span and dead amounts were complete when RUN fell. The
first frame of a close past a boundary waits as a frame ended by a beat.

The words of a frame are its header, eight dead words in block order, its
pair words in pair index order and its trailer (section 5.2). A frame without
singles therefore gives ten words. The words go to list mode through a
handshake (section 8.10), and the sweep waits while list mode cannot take
them.

The sweep of frame ``k`` must end before frame ``k + 2`` can receive a count.
From the first clock in which ``now`` is at or past ``(k + 2) * F - 8192``,
the sweep no longer waits: each remaining word of the frame that list mode
cannot take at once is dropped and counted in LM_DROP_LIVE, and a dropped pair
word is also counted in the trailer's lost field. The header, dead words and
trailer are dropped in the same way. Local singles take at most one RAM
operation in seven clocks, the shortest service of section 10.1, so the rest
of a sweep takes at most about 5,800 clocks, and about 6,400 with RS_EN set
(512 estimate words and the randoms trailer at one word per clock). It ends
before frame ``k + 2`` starts.

LT_FRAMES counts each frame whose sweep has ended. LT_SATURATED counts each
count that a sweep reads at ``2^19 - 1``, and the trailer's saturation bit
marks a frame with such a count.

UNIT_IDLE[11] is clear while a measurement is open or waits to open, while a
sweep runs or waits, and during the clearing pass. After RUN falls,
STATUS.IDLE therefore sets only when the last frame has been swept, and both
parities of the RAM are zero at every opening. That takes up to about 4,100
clocks while list mode keeps up (section 10.4), and up to the next frame of
the same parity while it does not.

8.12.5 Reset, time load and RUN
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Reset clears the measurement, the dead counts, the spans, the dirty bits and
the FIFO, and not the RAM. From the first clock after reset, brg_live writes
zero to all 2,048 words, one per clock, and UNIT_IDLE[11] is clear until the
pass ends. STATUS.IDLE is therefore clear for 2,048 clocks after reset, and
software waits for it before it loads tables or the time base. A RUN rise
during the pass opens the measurement when the pass ends.

A time-base load is accepted only while STATUS.IDLE is set, when no
measurement is open and no sweep runs, so no frame straddles a load. The frames
of the next measurement align to the new time base.

A RUN fall inside a frame ends it when the stream has drained. Its span holds
the clocks before the fall and its header has the stop flag. A RUN rise after
the measurement has closed opens a new one once the last frame has been
swept. When the new one opens in the frame of the stop, that frame gets a
second record with the rest of its span, and software adds the two.

8.13 List-mode compression
--------------------------

With CTRL.LM_COMPRESS set at a RUN rise, brg_lm codes each prompt and delayed
pair as a variable-length record and packs the records into 64-bit packed
words, in place of the coincidence words of section 5.2. Tags, snapshot words
and live-time words keep their formats and are never packed. With the
LM_TOF_SHIFT at 0 and LM_E_DROP clear, decoding a record gives
back exactly the coincidence word that the plain stream would have carried.

8.13.1 Settings
^^^^^^^^^^^^^^^

The settings below are latched at each RUN rise, together with LM_DOI and
SECTOR_ID, and hold until the next rise. A write while RUN is set takes
effect at the next rise.

==============  ===========  ===================================================
Setting         Used as      Function
==============  ===========  ===================================================
LM_COMPRESS     0 or 1       CTRL bit 12, records in packed words
LM_TOF_SHIFT    0 to 7       ``S_t``, right shift of the TOF before coding
LM_TOF_SHORT    4 to 15      ``W_t``, width of the short TOF code (clamped)
LM_E_DROP       0 or 1       energies left out of every record
LM_E_SHORT      1 to 7       ``W_e``, width of the short energy code (clamped)
LM_E_BASE       0 to 255     ``B_e``, base of the short energy code
LM_FLUSH        1 to 65535   flush timeout in periods (0 is used as 1)
==============  ===========  ===================================================

SECTOR_ID can be written only while STATUS.IDLE is set, and a write at
another time ends with PSLVERR and changes nothing (section 6.4), so the
sector of every single and every record stays fixed through a run.

8.13.2 Records
^^^^^^^^^^^^^^

A record is a string of at most 63 bits. Its fields are listed below in the
order in which they are written, and each field is written most significant
bit first. The energy value ``v`` of a member is its 8-bit energy field in
the standard format, or its 7-bit energy field in the layer format, as the
coincidence word in the format in use would carry it.

==========  ==========  ======================================================
Field       Bits        Content
==========  ==========  ======================================================
header      2           1, then the kind (0 prompt, 1 delayed)
local       11          local crystal index of the local member
remote      15          crystal address of the other member
layers      2           layer A, then layer B (layer format only)
TOF         5 to 17     ``t = TOF >>> S_t``; 0 and ``t[W_t-1:0]`` when
                        ``-2^(W_t-1) <= t < 2^(W_t-1)``, else 1 and ``t[15:0]``
energy A    2 to 9      ``d = v_A - B_e``; 0 and ``d[W_e-1:0]`` when
                        ``0 <= d < 2^W_e``, else 1 and ``v_A`` (8 or 7 bits)
energy B    2 to 9      the same for ``v_B``
==========  ==========  ======================================================

TOF is the signed 16-bit field of the coincidence word, and the shift is
arithmetic. The energy fields are absent with LM_E_DROP set. The local member
is the member whose sector bits [14:11] equal SECTOR_ID, and crystal A when
both do, which FAN bit 0 allows. Exactly one member of every pair is local
otherwise.

A decoder restores the word as follows. The local address is ``L = {SECTOR_ID,
local}`` and the other is ``R``. Crystal A is the lower of ``L`` and ``R`` and
crystal B the higher, so no order bit is needed. TOF is ``t << S_t``, whose low
``S_t`` bits are lost, and an energy is ``B_e + d`` or ``v``. With LM_E_DROP
set the energies are not recorded.

A record of the standard format is 28 bits plus its TOF and energy codes, and
63 bits when every code is long. The layer format adds the two layer bits and
shortens each long energy code by one bit, so its longest record is also 63
bits. With ``W_t = 12`` and ``W_e = 6`` a standard record whose codes are all
short is 55 bits, and with ``W_t = 8`` and LM_E_DROP set it is 37 bits.

8.13.3 Packed words
^^^^^^^^^^^^^^^^^^^

A packed word is laid out as follows.

=========  ===========  ==================================================
Bits       Field        Meaning
=========  ===========  ==================================================
[63:62]    kind         00
[61]       start        bit 60 begins a record
[60:0]     payload      record bits, from bit 60 down
=========  ===========  ==================================================

Records are written into the payload one after another from bit 60 down. A
record that does not fit continues at bit 60 of the next packed word. A flush
fills the rest of the payload with zeros.

A decoder concatenates the payloads of the packed words in the order written,
skipping every other word, and reads records. A 0 where a header begins means
that the rest of that word's payload is padding, and the next record begins
at bit 60 of the next packed word. A decoder can begin at any packed word with
the start flag set. A start flag that arrives while a record is incomplete
marks a break, and the incomplete record is discarded. Only a reset makes a
break (section 8.13.7).

8.13.4 Flushes
^^^^^^^^^^^^^^

A flush pads the partial word and writes it, and a flush of an empty partial
word writes nothing. The packer flushes in four cases.

1. A time tag or gating tag. In compressed mode each tag enters the packer in
   the prompt order of section 8.10, behind the prompt records taken before
   it, and passes through the packer's stages as a marker. When the marker
   reaches the partial word, the packer flushes, and the tag word is the next
   word that the packer writes. Every prompt record taken before the tag is
   therefore in a packed word written before it, and every later one in a
   packed word written after it, also when records were still in the
   packer's stages as the tag fell due. A tag counts as written for the
   arming of the next deadline (section 8.10) when its marker enters the
   packer.
2. A timeout. The partial word is flushed LM_FLUSH periods after the clock in
   which its first bit entered it, and written within 8 clocks of that when
   the output FIFO has room. A waiting drop tag goes first (sections 8.10 and
   8.13.6), so while pairs are dropped in every clock the drop tags can take
   every free clock of the output and the flushed word waits longer. With one
   pair per clock into brg_lm and a drop in every clock, packed words wait 18
   to 26 clocks past the bound. The pair rate that reaches brg_lm from the
   block's ports stays below that.
3. A RUN rise, ahead of the format word of section 8.13.5.
4. A drain. When RUN is clear and brg_lm's prompt and delayed stages and the
   packer's stages hold nothing, the partial word is flushed. STATUS.IDLE
   waits for that flush.

No record therefore straddles a tag or a format word.

8.13.5 Format word
^^^^^^^^^^^^^^^^^^

At every RUN rise, in both modes, after the flush of case 3, brg_lm writes a
format word (tag subtype 6), so that a list-mode stream can be decoded
without the registers. Every coincidence word, record and time tag written
after it uses its settings, and every one before it the settings of the
previous format word (from reset, the standard format, uncompressed). This
includes the words and records of pairs formed before a stop that leave after
the rise. The format word is laid out as follows. Bits not listed are zero.

=========  =============  ==================================================
Bits       Field          Meaning
=========  =============  ==================================================
[63:62]    kind           10
[61:58]    subtype        6
[56]       format         1 layer, 0 standard
[55]       packed         LM_COMPRESS
[54]       walk           WALK_EN (section 8.6.1)
[51:48]    sector         SECTOR_ID
[47:44]    eshift         LM_ESHIFT at the rise
[42:40]    TOF shift      ``S_t``
[39:36]    TOF short      ``W_t``, as used
[32]       energy drop    LM_E_DROP
[30:28]    energy short   ``W_e``, as used
[27:20]    energy base    ``B_e``
[15:0]     flush          LM_FLUSH, as used
=========  =============  ==================================================

LM_ESHIFT is applied when a pair reaches brg_lm, so the format word shows it
as at the rise, and software changes it only while RUN is clear.

RUN rises that wait together for the packer, as when RUN is toggled against a
stalled consumer, are followed by exactly one format word, which carries the
settings of the last of them. No word is written between those rises. A rise
waits for the packer when the packer's queue, which holds two entries, has no
room for its format word. A rise whose format word finds room keeps its own
word. A rise in the clock in which that format word enters the packer's queue is
not one of them. It waits for a format word of its own, with its own
settings, which follows the first.

8.13.6 Losses and order
^^^^^^^^^^^^^^^^^^^^^^^

Packed words, the tag words that follow markers and format words are never
dropped, because a lost packed word would corrupt the records on both sides
of it. They wait for room in the output FIFO, behind drop tags and ahead of
snapshot and live words, and the packer stops taking input while they wait.
A prompt or delayed pair that then finds its 4-entry stage full is dropped
and counted in LM_DROP_PROMPT or LM_DROP_DELAYED, and a gating edge that
finds a gating tag held is dropped and counted in LM_DROP_TAG as in section
8.10. A time tag is never dropped in compressed mode, because its deadline
waits while it is held. Every loss in compressed mode is thus a whole record
or a whole tag, and it is counted in the next drop tag. Snapshot words can
still be dropped at a full output FIFO.

Between two packed words the stream can hold drop tags, snapshot words and
live-time words, and, after a flush, time tags, gating tags and format words.
Delayed records are not ordered against prompt records or tags, as delayed
words are not.

The packer takes one record or marker per clock. It holds its input for one
clock when a record completes two packed words. LM_COUNT_RECORDS counts the
records packed, LM_PACKED_WORDS the packed words written, and LM_WORDS every
word written, packed words included.

8.13.7 Reset and RUN
^^^^^^^^^^^^^^^^^^^^

A reset loses the partial word and the records and markers in the packer's
stages, as it loses the words in brg_lm's FIFOs, a drop count that waits for
its drop tag and a format word that waits for room. The first packed word after
the next RUN rise begins a record at bit 60 and has the start flag set, so a
decoder discards a record that the reset left incomplete.

A pair formed before a stop and packed after the next RUN rise is coded with
the settings of that rise and follows its format word. Software that needs
every record of a run in that run's settings waits for STATUS.IDLE before it
sets RUN again.

8.14 Singles-rate randoms
-------------------------

The delayed comparator estimates randoms by counting them, which is noisy at
low counts. brg_live also estimates them from singles rates, which are far
higher. For every local block ``b`` and every import ``j`` and remote block
``k`` it counts the singles of a frame, and at the frame's sweep it writes the
expected number of random pairs between them, ``R = 2 * W * N_b * M_jk / F``,
to list mode with the frame's live-time words.

8.14.1 Counts
^^^^^^^^^^^^^

A measurement counts randoms when CTRL.RS_EN is set in the clock of the RUN
rise that starts it, which is the clock in which LT_EN and LT_LOG2 are taken
(section 8.12.1), also when the opening waits. RS_EN does nothing without
LT_EN. The measurement also takes WINDOW in that clock, and keeps that copy,
``W``, until it closes and its last frame has been swept. A RUN rise that
continues an open measurement changes neither RS_EN nor ``W``.

Each frame parity has 72 counts of 27 bits:

* ``N_b`` (8 counts) counts the local singles of block ``b``, crystal bits
  [10:8],
* ``M_jk`` (64 counts) counts the singles of import ``j`` (origin ``j + 1``)
  with remote block ``k``, crystal bits [10:8], that came through an owned
  import (the OWNED flag carried by the single, section 8.8) and whose sector
  is accepted, ``FAN[(crystal[14:11] - SECTOR_ID) mod 16]`` set, with FAN and
  SECTOR_ID as they are in the clock in which brg_live sees the single.

A single of the merged stream is counted by the rule of the crystal counts
(section 8.12.2): it arrives while a frame of the measurement is open, and it
is counted in that frame's parity, after the frame change that the single
itself makes. A single that the crystal counts would not count, or would
count in LT_DROP, is not counted. Only singles are counted, never watermarks,
and an import single that fails the OWNED or FAN test is not counted at all.
A count saturates at ``2^27 - 1``.

The counts are flops. Reset clears them, and the sweep of a frame zeroes the
72 counts of its parity after its randoms words (section 8.14.3). No count of
a parity changes from the clock in which its frame ends until its sweep has
zeroed it, because the merged stream is in time order and the next frame of
that parity opens at least one frame later.

8.14.2 Estimate
^^^^^^^^^^^^^^^

For a frame with ``N_b`` and ``M_jk`` both non-zero, let ``P = 2 * W * N_b *
M_jk``, an integer below ``2^60``, and let ``n`` be the index of its highest
set bit. The randoms word carries ``R = P / 2^LT_LOG2`` as a mantissa
``m = floor(P * 2^(31 - n))``, 32 bits with bit 31 set, and an exponent
``e = n - 31 - LT_LOG2``, so that ``R = m * 2^e``. The mantissa is truncated,
never rounded, and is exact when ``P < 2^32``. LT_LOG2 is the measurement's,
clamped to 18 to 30.

``2 * W`` is the resolving time of the comparators, because a pair is
accepted when its singles are less than WINDOW periods apart in either order.
``R`` is therefore the expected number of pairs of a counted local single of
block ``b`` and a counted single of import ``j`` and block ``k`` less than
``W`` periods apart, for singles spread evenly over the frame.

The counts of a frame cut by RUN (a header with the open flag, or a header
with the stop flag) hold only the singles of the trailer's span. Software
multiplies such a frame's ``R`` by ``2^LT_LOG2 / span`` to get the estimate
over the span.

``R`` counts the pairs before the comparators' own losses. The delayed count
of section 8.9 falls below it, because a window never extends, a group keeps
one pair, and a group can pair its local single with the single of an import
that is not owned. The shortfall grows with the merged rate of singles
``lambda`` per period, and the delayed count is about ``(1 - 1.2 * lambda *
W)`` times ``R``. Software applies its own correction before it subtracts
``R`` from the prompts.

8.14.3 Sweep
^^^^^^^^^^^^

The sweep of a frame of a measurement that counts randoms writes, after the
pair words and before the trailer, one estimate word for each ``b``, ``j``
and ``k`` with ``N_b`` and ``M_jk`` both non-zero, in increasing order of
``b``, then ``j``, then ``k``, at most 512 words. A randoms trailer follows
them, also for a frame without estimate words, and the frame's trailer comes
last (section 5.2). A frame without singles then gives eleven words. Then the
sweep zeroes the 72 counts of the frame's parity.

The randoms words go to list mode through the live-time handshake and follow
its admission rule and deadline (section 8.12.4). An estimate word dropped at
the deadline is counted in LM_DROP_LIVE and in the randoms trailer's lost
field, and one taken by list mode in its written field. The randoms trailer
is dropped in the same way as the trailer. A frame's set of estimate words is
complete when its randoms trailer arrives with a lost count of zero.

An estimate word's saturation bit is set when ``N_b`` or ``M_jk`` was read at
``2^27 - 1``. The randoms trailer's saturation bit is set when any of the
parity's 72 counts was, including a count without a partner.

8.14.4 Reset and RUN
^^^^^^^^^^^^^^^^^^^^

Reset clears the counts with the rest of brg_live (section 8.12.5). A run
whose opening waits for the sweep of an earlier run counts nothing until it
opens, so no single of one run is counted in a frame of another. WINDOW can
be written at any time. A write acts on the estimates of the next
measurement, and the frames of the current one keep ``W``, which their
headers carry (section 5.2).

9 Tables
========

9.1 Table list
--------------

Tables are reached through the indirect window of TBL_SEL, TBL_ADDR and
TBL_DATA. The tables are listed below. Writes take the low bits of the data.
Reads return the entry zero-extended, or sign-extended where the format is
signed.

====  ========  ==============  =====  ==================================  ==================================
Id    Name      Owner           Size   Address                             Entry
====  ========  ==============  =====  ==================================  ==================================
0     COEF      brg_pulse_eng   512    ``slot * 32 + tap``                 16-bit signed coefficient
1     DESC      brg_pulse_eng   32     ``slot * 2 + word``                 descriptor word (below)
2     POSMAP    brg_anger       32768  ``block * 4096 + iy * 64 + ix``     [8] layer, [7:0] crystal
3     GAIN      brg_energy      4096   ``layer * 2048 + block * 256 + c``  16-bit unsigned gain, 2.14
4     SKEW      brg_match       4096   ``layer * 2048 + block * 256 + c``  16-bit signed skew, fraction units
5     FINE      brg_tdc         1024   ``block * 128 + code``              16-bit fraction, 1/65536 period
6     FLOOD     brg_energy      4096   ``iy * 64 + ix``                    16-bit bin
7     SPECTRA   brg_energy      4096   ``select * 128 + bin``              16-bit bin
8     CDHIST    brg_tdc         128    ``bin``                             24-bit bin
9     BASELINE  brg_adc_ingest  32     ``lane``                            16-bit baseline, 12.4, read only
10    WALK      brg_match       136    ``block*16+k`` or ``128+block``     segment word or descriptor (below)
====  ========  ==============  =====  ==================================  ==================================

In the GAIN and SKEW addresses, ``c`` is the crystal within the block. A write
to BASELINE completes without error and is ignored. CDHIST can be
written as well as read. Ids 11 to 15 are unknown. A block with one layer
loads bit 8 of its POSMAP entries as zero and needs only the layer 0 halves
of GAIN and SKEW.

Some entries share one memory word: POSMAP entries ``4k`` to ``4k + 3``, the
two layers of one crystal in GAIN and in SKEW, COEF entries ``2k`` and
``2k + 1`` and the two bins of a FLOOD or SPECTRA word. A table write of such
an entry reads the word and writes it back with the one entry replaced, so the
other entries of the word keep their values. Loading COEF, POSMAP, GAIN or SKEW
therefore takes two clocks more per access than a table without shared words,
about 182 us more for a full position map.

A WALK segment word holds ``W[k]`` in [15:0] and ``D[k]`` in [31:16], both
16-bit signed; a WALK descriptor holds WALK_BASE in [17:0] and WALK_SHIFT in
[27:24]. Both read back as written in those fields, with the other bits zero.

The fields of descriptor word 0 are listed below. Bits of word 0 outside its
fields are not stored and read as zero. Word 1 holds SUMH in bits
[21:0], signed, which software sets to the sum of the ``m`` expanded taps.

=======  ========  ===========================================================
Bits     Field     Meaning
=======  ========  ===========================================================
[1:0]    TYPE      0 general, 1 symmetric, 2 antisymmetric, 3 runs as general
[6:2]    LEN_M1    ``m - 1``
[12:7]   OFFSET    alignment offset, 0 to 63 samples
[14:13]  NOUT      0 gives N = 1, 1 gives N = 2, 2 and 3 give N = 4
[20:16]  SHIFT     output shift
=======  ========  ===========================================================

9.2 Access
----------

A TBL_DATA access goes ahead only while STATUS.IDLE is set (section 6.4). The
request reaches the owning unit in the first access clock, and the unit
answers one to eight clocks later. ``pready`` is high in the clock after the
answer, so the access has 2 to 9 wait states. The access then advances
TBL_ADDR by one (modulo 2^16). TBL_SEL and TBL_ADDR can be
written at any time. Because tables are reached only while every unit is idle,
a table access never meets a datapath access. Reset clears no table except
CDHIST (bins to zero) and BASELINE (to 2048.0). Every other table, the kernel
descriptors and coefficients included, holds unknown values after power-up and
keeps its contents through a reset. A reset that falls between the read and
the write-back of a write to a shared word loses that write. The same reset
ends the APB access, so software repeats it.

9.3 Storage
-----------

Tables of up to 16,384 bits are kept in flops and larger ones in memory
macros. The storage of each table is listed below. The eight table macros, the
four of the sample store (section 8.2) and the count RAM of brg_live
(section 8.12) are the 13 macros of the block.

========  ==================================================
Table     Storage
========  ==================================================
COEF      flops
DESC      registers
POSMAP    four 2048 x 39 macros
GAIN      one 2048 x 39 macro
SKEW      one 2048 x 39 macro
FINE      flops
FLOOD     one 2048 x 39 macro
SPECTRA   one 2048 x 39 macro
CDHIST    flops
BASELINE  registers
WALK      flops (segment words) and registers (descriptors)
========  ==================================================

The COEF and FINE flops are clocked only when written (section 13), and a
lookup reads them with the same timing as a macro.

10 Budgets
==========

10.1 Pulse engine service time
------------------------------

The service time of a trigger is the number of clocks between its start and
the start of the next queued trigger. Symmetric and antisymmetric kernels read
one sample pair per clock, and the centre of an odd kernel is one read, so a
folded kernel takes ``ceil(m / 2)`` steps per output. A general kernel reads
one sample per clock and takes ``m`` steps per output. Every trigger that
starts takes at least five steps, because the correction multiplier is shared
between triggers and must not be overrun. The steps of one trigger are

``R = max(5, N * ceil(m / 2))`` (symmetric, antisymmetric),
``R = max(5, N * m)`` (general).

The store is written once per accepted strobe, at most once in four clocks,
and each write stalls the engine for one clock. The worst-case service time is
therefore

``service = R + ceil(R / 3)`` clocks.

This is the value used by the stale rule of section 8.2. The result pipeline
adds a fixed latency, which overlaps the next trigger and is not part of the
service time. Sample values are listed below.

==============  ====  ====  =====  ========
Type            m     N     R      service
==============  ====  ====  =====  ========
symmetric       32    2     32     43
symmetric       31    2     32     43
symmetric       32    4     64     86
symmetric       3     1     5      7
general         32    1     32     43
general         32    2     64     86
general         32    4     128    171
==============  ====  ====  =====  ========

The reference kernel (symmetric, m = 32, N = 2) takes 43 clocks against a
budget of 48 and a rated-load spacing of 90 clocks, so the engine is about 48%
busy at rated load. The sustainable trigger rate of the instance is 360 MHz
divided by the service time. Reference triggers back to back were measured at
42.7 clocks each in simulation.

10.2 Trigger queue
------------------

A trigger waits in the queue for its window and its pile-up decision, at
least ``max(offset + N - 1, PILEUP_LEN - 1)`` samples, plus the service of the
records ahead of it. With the reference kernel, PILEUP_LEN = 32 and rated
Poisson load, the queue is estimated to be full with a probability near 5e-8
per trigger, about 0.2 dropped triggers per second per instance, which no
simulation of a few milliseconds can show. At offset 63 the wait doubles and
the estimate rises to a few drops per second. Such drops are counted in
QUEUE_OVF, and their hits end as TDC orphans.

10.3 Latency
------------

The latency from a trigger to the sorter must stay within L (1024 periods by
default), and with ICS_EN set within L - ICS_WINDOW (section 8.7.1). It is the window (up to ``offset + N - 1`` samples, 128 clocks for
32 samples), the queue wait (up to 15 services, 645 clocks for the reference
kernel) and the service and unit pipelines (under 100 clocks), about 870
clocks. At offset 63 the total approaches 1,010 clocks, so L must be raised
for long offsets with long queues. SKEW and the time-walk correction of
section 8.6.1 together move a single's time by at most 16 periods before the
sorter, which the margin between about 870 and L absorbs.

The mean sorter occupancy is 4 M/s x 2.84 us, about 11 of 32 entries, and it
does not grow while the merge waits, because release never waits for the
merge. The local merge FIFO holds about 6 singles on average while the merge
waits for the slowest import (link plus watermark gap, up to 1.5 us).

A coincidence is emitted after the remote L (2.84 us), the link (assumed
under 0.5 us), the wait for the slowest import watermark (at most 1 us) and
the window and pipelines (under 0.2 us), about 4.6 us against the 8 us
target. In compressed mode a record can wait in the partial word for up to
LM_FLUSH periods (1.4 us at the reset value), about 6.0 us in all.

10.4 Live time
--------------

A single takes one read-modify-write of the count RAM, one per two clocks, and
the merge gives brg_live at most one beat per two clocks, so the crystal FIFO
holds at most two singles. At rated load, a frame of 2^18 periods holds about
2,900 local singles, which dirty nearly every group, so its sweep reads most
of the 2,048 words. A sweep takes two RAM operations per pair word, four
clocks, and about 4,100 clocks for all 1,024 pairs when list mode keeps up,
about 11 us against a frame of at least 728 us. A frame without singles takes
its ten words and no RAM access.

With randoms counted, a sweep adds at most 512 estimate words and the randoms
trailer, one per clock when list mode keeps up, so a sweep that writes every
word ends about 12.5 us after it starts. A sweep that list mode holds still
meets its deadline of section 8.12.4, because the remaining words are dropped
at one per clock after it.

11 Loss Accounting
==================

Every local trigger ends in exactly one outcome: a member of a prompt pair, a
member of a pair formed elsewhere, a multiple, unpaired, or one loss counter.
A partial (section 8.7.1) is a local trigger. It ends as a loss before the
sorter (ADC_ORPHAN or SORT_LATE) like any single, and once in the sorter as a
member of a recovered single or in ICS_UNPAIRED. A recovered single holds two
triggers: one ends with the single's own outcome, and ICS_RECOVERED accounts
for the other. Once STATUS.IDLE is set after traffic, and with no counter
clear in between, the counters therefore satisfy:

``TRIGGERS + TAIL_TRIGGERS = QUEUE_OVF + STALE + PILEUP + ENERGY_REJECT +
ADC_ORPHAN + SORT_LATE + ICS_UNPAIRED + ICS_RECOVERED + LOCAL_OVF + P_PAIRS +
P_ELSEWHERE + P_MULT_LOCAL + P_UNPAIRED_LOCAL + P_OVF_LOCAL``

Every prompt pair and every pair formed elsewhere holds exactly one local
member. Two partial identities hold at every idle point:

* ``TRIGGERS + TAIL_TRIGGERS = QUEUE_OVF + STALE + PILEUP + PE_EVENTS``
* ``PE_EVENTS = ENERGY_REJECT + ADC_ORPHAN + SINGLES``

With ICS_EN clear, ICS_RECOVERED and ICS_UNPAIRED stay zero, except for
partials that were in flight when it was cleared.

Every accepted hit ends matched or as a TDC orphan. Every single counted in
IMPORT_SINGLES ends as a prompt outcome by import origin or in IMPORT_ORDER
(which also counts dropped watermarks and invalid beats), or in
IMPORT_DISCARD when RUN or EN is cleared while it is held (section 3.6).
Every single that enters the delayed path ends as a delayed outcome by origin
(D_PAIRS to D_OVF_IMPORT, a delayed pair holding one local and one import
member), in DELAY_DROP or in DELAY_FLUSH. Export drops, import discards, delay
FIFO drops, delayed path flushes, histogram drops and list-mode drops do not
end a local single and are counted on their own. Early sorter releases are not
losses.

brg_live only counts, so live time ends no single, and LT_DROP and
LM_DROP_LIVE are not outcomes. Every local single of the merged stream that
arrives while a measurement is open or waits to open is counted once, in the
count of its crystal or in LT_DROP. For a run that a measurement covers from
its opening, with no count saturated and no pair word lost, the counts of all
its pair words and LT_DROP therefore add up to
``P_PAIRS + P_ELSEWHERE + P_MULT_LOCAL + P_UNPAIRED_LOCAL + P_OVF_LOCAL``.
The randoms counts ``N_b`` are the same singles by block, less those counted
in LT_DROP.

In compressed mode a list-mode loss is a whole record or tag (section
8.13.6), and it is counted as in plain mode.

12 Meeting Requests
===================

Where two requests meet on one address or resource, the outcome is listed
below. "Free" means that the order is not specified and tests must accept
either.

=============================================  ================================================================
Case                                           Outcome
=============================================  ================================================================
counter clear and increment, one clock         counter equals the increment
snapshot latch and increment or clear          snapshot holds the values before that clock
IRQ_STATUS event and write-one clear           bit stays set
table access while STATUS.IDLE is clear        PSLVERR in the first access clock, no table access
CTRL.RUN set while a command pass runs         pass completes, histogram updates meeting it are dropped
RUN set during CD_BUILD, hit meets the pass    pass completes, that hit's fraction is not specified
time load (``time_sync`` or CMD) while busy    ignored, IRQ_TIME_IGNORED
``time_sync`` edge and CMD.TIME_LOAD together  one load
CD_BUILD and CD_CLEAR in one write             not specified, software must not do it
trigger in several blocks on one strobe        queued lowest block first, one per clock
trigger while its pending register is full     dropped, QUEUE_OVF
close trigger dropped, REJECT_BOTH set         partner still in the queue is marked pile-up
store write and engine read of one bank        engine stalls one clock
store write over a queued trigger's window     stale record if the window cannot survive service
histogram bin updated back to back             both updates count (bin + 2), by forwarding
two bins of one word updated back to back      both bins count, by forwarding of the word
event matching several SPEC_SEL entries        lowest select only
equal timestamps in the sorter                 arrival order
partial and candidate at equal times           joined if the rule holds; the crystal of the larger energy,
                                               the opener's (first arrived) on equal energies
candidate exactly ICS_WINDOW periods later     inside the recovery window, joined if the rest holds
partial sum exactly E_LOW or E_HIGH            inside the window, joined if the rest holds
energy exactly ICS_E_LOW                       partial (ICS_EN set)
partial head, two oldest entries changing      the head waits one clock after each change
ICS_EN cleared with partials in flight         they end recovered or unpaired, none as a single
single older than a beat released that clock   late, dropped
equal timestamps on two merge inputs           lower input index first, local first
watermark and single at equal time, merge      lower input first, the single waits for it
stale import rejoining during a selection      rejoins only at or above the selected time
single at exactly ``t_open + WINDOW * 4096``   outside the window, closes the group
time tag due inside an open window             held until the prompt watermark or a prompt pair reaches T
time tag and gating tag with equal T           time tag first
prompt, delayed and snapshot words together    free between kinds, prompt order kept
snapshot request while one is written          held, further requests merge
energy exactly E_LOW or E_HIGH                 inside the window
match with ``abs(r)`` exactly MATCH_TOL        matched
hit and event of one block in one clock        the event sees the hit
import beat accepted at the CTRL.RUN write     classified by RUN before the write
delayed group closing in clock F               not closed, members counted in DELAY_FLUSH
DELAYED_EN set while a flush is counted        path restarts when the count is complete
LM_DOI written while RUN is set                format changes at the next RUN rise
LM_DOI and RUN set in one write                the run uses the new format
LT_EN or LT_LOG2 written while RUN is set      takes effect at the next RUN rise that opens a measurement
RS_EN or WINDOW written while RUN is set       randoms take them at the next RUN rise that opens a
                                               measurement, the comparators use WINDOW at once
RUN rise while brg_live sweeps or clears       measurement opens when the unit is idle, singles before in LT_DROP
RUN rise before the stream has drained         the open measurement continues with its own LT_LOG2
beat at exactly the end of the open frame      ends the frame, a local single is counted in the next
increment and sweep on one word                both act, by forwarding between the two operations
staging FIFO full past a sweep's deadline      live word dropped, LM_DROP_LIVE and the next drop tag
time load or table access in the clearing      refused as while busy (STATUS.IDLE clear)
pass
SECTOR_ID written while STATUS.IDLE is clear   PSLVERR, SECTOR_ID unchanged
LM_COMPRESS or a packing setting written,      takes effect at the next RUN rise
RUN set
tag falls due with records in the packer       tag word after the packed words of those records
RUN rise with records in the packer            they keep the old settings, flush, format word, then new
flush timeout and marker in one clock          one flush
packed word and snapshot or live word waiting  packed word first
record completing two packed words             packer input held for one clock
SORT_LATENCY or STALE_LIMIT written, RUN set   stale marks use the new values from the second clock after
                                               the access phase, and from the third for an import whose
                                               frontier is invalid
=============================================  ================================================================

13 Reset, Clocking and Power
============================

Reset clears all control state: registers to their reset values, counters,
the time base, every valid flag, queues, FIFOs, the sorter, the merge and the
comparators, pending tags and snapshots, the packer's partial word and
stages, the code-density bins, the
baselines (to 2048.0) and the live-time state other than its RAM, which
brg_live then clears in a pass of 2,048 clocks (section 8.12.5). It clears no
other table and no data register. The port
behaviour during reset is given in section 3.9. The block has one reset domain,
so a reset always applies to the whole block.

Every unit has a clock gate for its core, and storage or register groups with
their own rate have gates of their own. Each enable is the activity of what
the gate drives (a valid input, non-empty storage, a table access or command
pass, a due timer deadline), or the unit's CG_FORCE bit, or CG_ENABLE clear,
or reset, or ``test_cg_en``. The gates of the memory macros, of the COEF and
FINE flops, of the FIFO words of brg_xchg, of the counter shadow and of the
upper time-base digits are the exception. They act as write, read or carry
enables of what they drive, so they open only for such an access. The gates
are listed below.

==============  ==============================================================
Unit            Gates and the clocks in which they open
==============  ==============================================================
brg_adc_ingest  one per pipeline stage group (sample, sum, baselines and rise
                limit), each in the one clock of each strobe in which it
                loads, one for the trigger and freeze state of the blocks,
                which opens only for a strobe that may change it, gates for
                the decided index, the pending records and the picker, which
                open only for trigger decisions, one for the count ``R`` of
                strobes seen with RUN set (8.1.1), which opens only in a clock
                that changes it, and one for the registered dead amounts,
                which opens only near a trigger
brg_pulse_eng   core (trigger start to result, table access), trigger queue
                (arrival, head check, pop), write tracking (each store write),
                retire order (record push and pop), one per store macro
                (writes clock both macros of a bank, a read only the macro of
                the block being served), and the COEF flops, with one gate
                for all writes, one per 64-bit group (a write of it) and one
                for the read register (a coefficient read or a table access)
brg_xchg        one above all others (any of them open), core (beats, a
                moved frontier, due deadlines, stop), one for each import
                and for each merge group below the merge gate, each open one
                clock after its work, one per word of the import, local merge
                and export FIFOs (a write of that word), and one for the
                copies of the stale limits (a write that changes SORT_LATENCY
                or STALE_LIMIT)
brg_coinc       core, the delay FIFO, the import queue, the members, held pair
                and pair stages of each window (singles and pairs), the stage
                data of each window (a beat in the stages), and the delayed
                merge's beat, frontier, selection and output registers (their
                load clocks)
brg_tdc         core, and the FINE flops, with one gate for all writes, one
                per 64-bit group (a write of it, by the table or the build
                pass) and one for the read register (a lookup or table read)
brg_match       core, the time-walk registers (records with WALK_EN set and
                WALK table accesses), and the walk segment array (a read or
                write of it)
brg_lm          core, the packer, which loads only on records, markers,
                flushes and the format word, and the staging and output
                FIFOs (a push or a pop)
brg_sort        core (singles, held entries, beats, due deadlines), and the
                entries, input single, joined single and drain bound (a single
                in the input register or the array, or one that has just
                left); the registered pair check of scatter recovery loads
                only in the clock after the two oldest entries change
brg_csr         register file and table window, the command, interrupt,
                settle and edge registers (a change of one of them), the
                snapshot request flags and read port (a change or a read),
                the counter shadow (a snapshot latch), one per counter group
                below one gate for all groups, which opens only in a clock
                with an increment or a clear of one of its counters, and the
                time base's digits above its low four bits (a carry into the
                digit, a load or reset)
brg_live        core (local singles, non-zero dead amounts, frame boundaries
                of ``now`` and frame ends in the merged stream, the sweep and the
                clearing pass), and the count RAM's macro, clocked only in a
                clock that reads or writes it, and the randoms counts with
                the estimate pipeline (a counted single, the randoms part of
                a sweep)
others          one core gate each
==============  ==============================================================

Only the low four bits of the time base count on the ungated clock. A
register of several bits on the ungated clock loads only in a clock that
changes it, so that synthesis can give it a clock gate. A few registers of one
bit stay on the ungated clock and take their input in every clock, among them
the stage flags of the ingest, the ``gate_in`` synchronizer of list mode and
the due flag that the exchange imports share. A flop toggles only when its
input changes, and one flop cannot share a clock gate, so a load enable would
add logic and save nothing. Timers compare a
stored deadline with the ungated ``now``, so an armed timer does not hold a gate open,
and a due deadline opens it. A deadline is armed at reset release, at each
time-base load, when RUN rises, at each event that moves it and, for the
exchange's stale deadlines, at each write of SORT_LATENCY or STALE_LIMIT, and
in no other clock. The pulse engine's core gate is open only from a trigger's start
to its result and for table access. PE_BUSY counts every clock in which the
core gate enable is high, one clock late, including the clocks forced by
CG_ENABLE clear or CG_FORCE bit 17, so the duty below is measured with
CG_ENABLE set and CG_FORCE clear.

At 10% of rated load the core gate enable must be high in under 20% of clocks.
It is open about 55 clocks per trigger for the reference kernel, so about 6%
is expected. The requirement that the pulse engine's enables be active in
under 20% of cycles is checked on the core gate alone, because the write
tracking gate and the clocks of the store macros open on every accepted
strobe, one clock in four at any load. In the idle test (RUN set, baseline
noise only, imports carrying watermarks only), the reported power must be
under 25% of the rated-load figure.

14 Departures from the Plan
===========================

The specification differs from the architecture plan in the points listed
below. Each change has its reason.

====  ==========================================================  ================================================================
No.   Change                                                      Reason
====  ==========================================================  ================================================================
1     step detector disabled after a trigger until one strobe     the leading edge of every pulse raised false tail triggers
      rises by no more than PILEUP_STEP
2     freeze limited to FREEZE_MAX strobes, ignored while RUN     a pedestal step above re-arm froze a block for good
      is clear, baselines reset to 2048.0
3     an import without a beat blocks the merge for at most       an enabled but silent import blocked the merge forever
      STALE_LIMIT periods, then is stale
4     pile-up decided from a saturating gap counter when the      the 16-bit index wrap rejected good singles at low rates
      trigger fires
5     built fine-table values clamped at 65535                    a code beyond the last calibrated bin wrapped to fraction 0
6     stale check covers the worst-case service time              samples could be overwritten during a long service
7     TDC words are discarded at once while RUN is clear          simpler than draining, and the fine tables see no lookups
8     watermarks coalesced in a pending register at full FIFOs    a full FIFO must not stall the sorter or lose progress
9     a prompt pair also releases a held tag                      a pair opened after T could otherwise precede the tag
10    a stale import rejoins only in a clock without an emit,     a rejoining or newly filled input could otherwise break order
      and the emit acts on the values registered at select
11    every import head is checked against ``M``                  ``M`` moves on while an import is out of the tree, so its
                                                                  first beats back could otherwise go back in time
12    only the front hit of a block is a match candidate, after   the same result as the first in window among four while a
      every too-old hit the record sees is removed                block's hits arrive in time order, which the TDC keeps
13    every trigger takes at least five engine steps              the shared correction multiplier must not be overrun
14    sorter watermarks stop while RUN is clear once past the     a watermark every WM_INTERVAL would keep the units busy, so
      last single by the widest delayed window                    STATUS.IDLE would never settle
15    an import holding a beat is never marked stale for lag      its frontier moves at the next select, and once stale its
                                                                  held singles would be dropped as ``M`` passed them
16    a partial released from a full buffer in the clock after    the pair check is registered to keep the sorter at 360 MHz,
      its two oldest entries changed, or arriving older than      and a forced release cannot wait for it
      every held entry, leaves unpaired
17    a live-time measurement opens only when brg_live is idle,   a frame opened while the sweep of the same parity runs would
      and a RUN rise before the stream has drained continues      add its counts to the frame being swept
      the open measurement
18    a sweep stops waiting for list mode 8192 periods before     the rest of the sweep must still fit before the next frame
      the next frame of its parity                                of that parity can receive a count
19    the reject-both look-back counts only strobes seen with     strobes outside RUN lie outside the measured span, and the
      RUN set, and is exact for PILEUP_LEN up to 128              gap counter saturates at 255
20    header and trailer of a frame share tag subtype 3           the plan has four live-time words and three subtypes
21    the span of a frame is taken at the frame's boundary of     the frame ends in the merged stream later than ``now`` leaves
      ``now`` and at RUN edges                                     it, and a long run covers many frames
22    the format word is written at every RUN rise, also          a packed word and a plain prompt word share kind 00, so the
      with LM_COMPRESS clear                                      decoder must learn the mode at every rise
23    the local member of a record is the one in SECTOR_ID, and   FAN bit 0 admits imports of the local sector, so both members
      crystal A when both are                                     can carry SECTOR_ID
24    LM_TOF_SHORT and LM_E_SHORT are used clamped, and           every written value then has a defined record
      LM_FLUSH 0 as 1
25    the packer's accumulator holds 123 bits, not at least 128   a record is taken only while less than one full word is held,
                                                                  or less than two while one is written, so at most 60 + 63
                                                                  bits are ever held and further flops would always hold zero
26    the counts of randoms words written and lost travel in a    the frame trailer has one free bit, and the two counts need
      randoms trailer just before the frame trailer               22 bits
27    a frame header carries ``W - 1`` in four bits, and the      the header has four free bits, and WINDOW is 1 to 16
      header of every measurement carries it
28    WALK saturates at the 16-bit signed range                   a table that breaks continuity could otherwise move a time
                                                                  by more than the 8 periods the latency bound allows
29    WALK_EN is bit 54 of the format word, and WALK_CTRL sits    bit 54 is free in the format word, and 0x0128 is the next
      at 0x0128                                                   free register address
30    FINE entries are 16 bits in 1/65536 of a period (release    the timestamp is rounded once, after the fine fraction, SKEW
      1.8); a release 1.7 value of 2048 now reads as 1/32 of a    and the walk correction are summed in sixteenths of an LSB
      period, so software loads 16-bit values
31    the walk sum carries eight fraction bits per lane, and      the sum of four floored lanes lay up to four units low, which
      WALK16 is rounded half up in sixteenths of an LSB           a steep segment turned into several LSB
====  ==========================================================  ================================================================

15 Protocol Models
==================

15.1 Rules fixed by the models
------------------------------

The ordering rules of the singles link were model-checked before the merge
was written. Two Murphi models are kept in ``model/`` and run by
``make model``. They confirmed the rules of sections 8.7 and 8.8 and settled
the points listed below, which the text above already states.

====  =====================================================================
No.   Rule
====  =====================================================================
1     Only a head single that has passed its checks sets a frontier.
2     Equal frontiers go to the lower input even when its frontier is a
      watermark, so a single at the same time waits for that input's next
      beat or for its stale mark.
3     A stale import must not rejoin against the merge output time as it
      stood before an emit. The models rejoin in the emit clock against the
      selected time. The RTL rejoins only in a clock without an emit, against
      the merge output time, which is equally safe.
4     The emit acts on the winner and head kind registered at select.
5     Every import head is checked against the merge output time, not only
      the head of a stale import.
6     An enabled import that never sends a beat is marked stale after
      STALE_LIMIT periods.
7     A watermark that finds the local merge FIFO full waits in a pending
      register, and a single that enters later supersedes it.
====  =====================================================================

15.2 Cases for tests
--------------------

Each case below is a counterexample that a model produced, either from the
first version of a rule or from a variant of the model with the rule weakened.
Each needs a directed test on the merge.

====  ==========================================================================  ==========================================
Case  Stimulus                                                                    Expected
====  ==========================================================================  ==========================================
C1    local watermark at ``w`` and an import single at ``w``, local quiet for     single leaves after the local input's next
      WM_INTERVAL                                                                 beat, never before a local single at ``w``
C2    stale import whose first new beat lies between ``M`` and the time           import stays out for that cycle, output
      selected in the same cycle                                                  stays monotonic
C3    a single reaches the empty leaf of the selected input between select and    watermark emitted for that cycle, single
      emit, later than another member's frontier                                  follows in time order
C4    RUN rises after local-only traffic, an import sends beats older than        beats dropped and counted (IMPORT_ORDER),
      the merge output                                                            output stays monotonic
C5    an import's only single taken after a much older watermark (section 8.8)    frontier stays at the single's time, no
                                                                                  stale mark, no watermark regress
C6    import enabled from reset whose far end never sends                         stale after STALE_LIMIT, merge proceeds,
                                                                                  IMPORT_STALE counts once
====  ==========================================================================  ==========================================

