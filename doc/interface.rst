Interface specification
=======================

Poteau-LLC is a memory-side last-level cache of 2 MiB. It sits between the SoC's AXI fabric and the DDR controller and holds 64-byte lines in four slices of 512 sets by 16 ways. Five AXI4 subordinate ports take requests from the application cluster, three radio DMA engines and the packet engine. One 256-bit AXI4 manager port goes to the DDR controller. Registers are reached over APB4. The cache keeps no coherence of its own: the cluster keeps its caches coherent, and every port sees one memory image.

This document specifies what you see at the ports and registers. It is written so that you can verify the block from it without reading the RTL. Where requests can meet on one address or one resource, it gives the outcome or says that the order is free.

Clock and reset
---------------

Everything runs on ``i_clk`` (600 MHz target). ``i_rst_n`` is a synchronous active-low reset of the whole block. There is one clock domain. The reset passes two register stages on its way to the units, so every unit enters and leaves reset on the same edge, two cycles after ``i_rst_n``. A reset of one cycle resets the whole block. After power-up you hold ``i_rst_n`` low for at least three cycles, because the two stages start unknown. The AXI peers are expected to be reset with the block.

While ``i_rst_n`` is low, and afterwards until every slice has cleared its tag and state memories (``STATUS.INIT_DONE``, 512 cycles after reset is released, plus a few cycles), every AXI ready output (AWREADY, WREADY, ARREADY) is low, BVALID and RVALID are low, and the manager port offers nothing on AR, AW or W. RREADY and BREADY are low while ``i_rst_n`` is low and in the first two cycles in which it is high again. All of this also holds in the two cycles after ``i_rst_n`` falls, before the reset has reached the units. A transfer offered in the first cycle in which ready is high is accepted normally.

APB answers with wait states until the block has left reset: PREADY is low in every cycle in which ``i_rst_n`` is low and in the first three cycles in which it is high again. An APB transfer started in that time completes in the first access cycle after it, with the register file out of reset. Outside reset every access completes in its first access cycle.

A reset in mid-traffic drops every transfer in flight without a response. After it the cache is empty and disabled, and every register holds its reset value.

``i_mem_ready`` comes from the DDR training logic and is synchronized inside the block (two flops). It is expected to rise once. ``STATUS.MEM_READY`` shows the synchronized value.

AXI4 subordinate ports
----------------------

The five ports share one set of signal vectors, indexed by port: 0 cluster, 1 to 3 radio DMA engines 0 to 2, 4 packet engine.

=================  =========  ===================================================
Signal             Width      Use
=================  =========  ===================================================
``i_s_aw*``        see below  AWID 6, AWADDR 40, AWLEN 8, AWSIZE 3, AWBURST 2, AWUSER 4
``i_s_w*``                    WDATA 128, WSTRB 16, WLAST
``o_s_b*``                    BID 6, BRESP 2
``i_s_ar*``                   ARID 6, ARADDR 40, ARLEN 8, ARSIZE 3, ARBURST 2, ARUSER 3
``o_s_r*``                    RID 6, RDATA 128, RRESP 2, RLAST
=================  =========  ===================================================

Every port accepts INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats and FIXED bursts of 1 to 16 beats, with sizes of 1 to 16 bytes and unaligned start addresses, as AXI4 allows. A burst must not cross a 4 KiB boundary. Exclusive accesses, AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not supported, and the signals are not present. Each port accepts up to 32 read bursts and 32 write bursts outstanding. W beats are taken in AW order, and a port may hold WREADY low until the burst's AW is accepted.

User signals
^^^^^^^^^^^^

=============  ======================================================
Bits           Meaning
=============  ======================================================
AxUSER[2:0]    partition of the access, 0 to 7
AWUSER[3]      stash hint (radio ports 1 to 3 only; ignored on ports 0 and 4)
=============  ======================================================

The partition decides only where a missing line may be allocated and whose counters change. It never affects whether an access hits.

Response order
^^^^^^^^^^^^^^

- Read bursts with the same ARID return in the order they were accepted. Read bursts with different IDs may return in any order. The beats of one burst are never interleaved with another burst's beats.
- Write responses with the same AWID return in the order the AW transfers were accepted. Different IDs may complete in any order.
- There is no ordering between reads and writes, as in AXI4.

Response codes
^^^^^^^^^^^^^^

Every response is OKAY except in the cases below, which return SLVERR. DECERR is never returned.

==============================================  ==============================================
Case                                            Response
==============================================  ==============================================
memory not ready, outside the live CAR window   SLVERR on every R beat (RDATA zero) or on B,
                                                and no slice or memory traffic is caused
read of a line whose memory read failed         SLVERR on every beat that reads that line
                                                (RRESP not OKAY on either memory beat)
read of a line with an uncorrectable word       SLVERR on every beat, of any size, whose
                                                16-byte slot of the line holds such a word
miss in the live CAR window, memory not ready   SLVERR (R beats of that line, or B)
write to a line whose fill failed               OKAY: the write is performed in DRAM
==============================================  ==============================================

The check for memory-ready is made per burst when its address is accepted. A burst accepted while memory is not ready, and lying outside the live CAR window, completes with SLVERR even if memory becomes ready meanwhile. An SLVERR on R still returns every beat of the burst with RLAST on the last.

A write's B is returned once every line it touches is committed in the cache (written into a hit line, merged into a miss in flight, or placed in the write-back buffer). A write that later fails in DRAM (BRESP error on the manager port) is already acknowledged: it is logged and raises the error interrupt.

AXI4 manager port
-----------------

The manager port is 256 bits wide. Every transfer is one line: a burst of two beats (AxLEN 1, AxSIZE 5, INCR) at a 64-byte-aligned address.

- Reads use ARID = {slice, MSHR} (2 + 5 bits), so up to 128 reads are outstanding. The port accepts R beats at all times (RREADY high). R beats of different IDs may interleave.
- Writes carry WSTRB from the bytes being written. A whole-line write-back has every strobe set; a write that bypasses the cache carries only the bytes written. AWUSER[0] is set when any 8-byte word of the line is poisoned; such words carry their data as stored, and the controller should mark them.
- The block never has two writes of one line outstanding, and never reads a line while a write of it awaits its B, so the DDR controller may reorder different IDs freely. For this rule an AR or AW counts from the cycle in which it is first offered.
- W beats of a write may be issued before its AW, as AXI4 allows.
- While memory-ready is low, no new transfer is offered on AR, AW or W. A transfer already offered when memory-ready falls stays offered until it is taken, and a W burst already started is completed, as AXI4 requires.

Address mapping
---------------

======================  ==================================================
Field                   Bits
======================  ==================================================
line offset             PA[5:0]
set index               PA[14:6] (the same in every slice and slice count)
tag                     PA[39:15]
slice, 4 slices         PA[7:6] ^ PA[16:15] ^ F2
slice, 2 slices         PA[6] ^ PA[15] ^ F1
slice, 1 slice          0
======================  ==================================================

F2 is the XOR of the 2-bit groups PA[18:17], PA[20:19], ..., PA[38:37] and {0, PA[39]}. F1 is the XOR of every bit of PA[39:16]. ``slice_hash`` in ``rtl/pt_pkg.sv`` is the reference implementation. With S enabled slices, every aligned window of S x 32 KiB places exactly one line in every (slice, set), because the lowest slice term lies in the set index and the next lies just above it.

The slice count is set in ``CTRL.SLICES``. With one or two slices, the other slices hold nothing and the capacity is 512 KiB or 1 MiB.

Caching
-------

After reset the cache is disabled (``CTRL.ENABLE`` = 0). A disabled cache allocates nothing. A read or write that misses goes to DRAM (a write with its strobes), and one that hits a line already cached is performed in the cache. Such lines are still written back when evicted by maintenance. Whether an access allocates is decided at its home lookup, so a miss that looked up with the cache enabled installs its line even if ENABLE is cleared before its fill.

With the cache enabled, a read miss fetches the line and allocates it, and a write miss allocates the line, merging the written bytes into the fetched data. A write covering all 64 bytes of a line allocates without a memory read. The line is placed in a way of its home set chosen as follows:

#. The candidates are the ways in the mask of the access's partition (``PART_MASKn``), at the moment the line is installed, minus ways locked by CAR, minus ways held by other installs in progress in the same set.
#. An invalid candidate is taken first, the lowest-numbered one.
#. Otherwise the replacement policy (``CTRL.POLICY``) chooses. SRRIP keeps a 2-bit value per way: a new line gets 2, a hit sets 0, the victim is the lowest-numbered candidate with the highest value, and when that value is below 3 every candidate's value is raised by the difference first. Tree-PLRU keeps 15 node bits per set, walked from the root, taking the other half wherever the pointed half holds no candidate; every hit or install points its path away from its way.
#. If there is no candidate, the access takes the no-allocate path: a read is answered and not kept, written bytes go to DRAM.

A dirty victim is written back to DRAM as a whole line. Masks may overlap and may change at any time, under traffic. A mask change affects only installs whose tag write comes in the fourth cycle after the register write or later (Register writes), never lines already held: lines in ways removed from a mask stay and stay hittable until replaced. A policy switch reinterprets the stored bits and affects only victim choice.

A hit is served from the cache whatever its partition and mask. A write hit updates the line in place and marks it dirty.

A write that sets no strobe in a line (WSTRB zero on every beat that touches it) completes with OKAY for that line and changes neither the cache nor DRAM. It allocates nothing and causes no memory traffic.

Stash hint
^^^^^^^^^^

A write on a radio port (1 to 3) with AWUSER[3] set whose line lies inside that radio's ring window (``STASHr``) is a stash write. Each window holds ``NUM_BUFS`` buffers of ``BUF_SIZE`` bytes from ``BASE``. A line whose offset within its buffer is below ``HDR_LINES`` x 64 bytes is a header line: it allocates in the window's partition (``STASHr_CFG.PART``), not in AWUSER's, and a partial header line is merged with the fetched line. Every other line of the window is payload: on a miss it goes straight to DRAM and allocates nothing, and on a hit the cached line is updated in place. A hinted write outside the window, or with the window disabled, is an ordinary write. Reads are never affected by the windows.

Set cooperation
---------------

When retention is on (``CTRL.RET_EN``), a slice can keep a line evicted from a set under pressure in another set of the same slice with low pressure, as described in the set-cooperative cache paper, Section II. Retention never changes the data an access returns; it changes hits, misses and memory traffic.

Pressure
^^^^^^^^

Each set has a pressure counter of 0 to 15, reset to 0. An access that allocates (a read or write on the allocating path, not a disabled cache, a payload stash or a no-allocate path) and misses its home set adds 1, including when it then hits a retained copy elsewhere. An access that hits its home set subtracts 1. Both saturate. A background scanner reads the counters of all 512 sets in 64 cycles and, at the end of each sweep, registers the minimum and maximum and the four sets of lowest pressure (ties to the lower set). The thresholds are computed from those registered values with alpha a = ``SC_CFG.ALPHA`` in 1/64 steps:

- set s is a source when 64 p(s) > 64 max - a (max - min);
- set d is a destination when 64 p(d) < 64 min + a (max - min).

SCT and retention decision
^^^^^^^^^^^^^^^^^^^^^^^^^^

Each set has a table (SCT) of four pointer slots. A pointer holds a destination set and the count of this source's lines retained there (0 to 18). ``SC_CFG.SCT_LIMIT`` (0 to 4) selects the slots that may receive new retentions: slots 0 to limit-1. Slots at or above the limit are still searched and counted down, and are freed when their count reaches zero.

When a victim L is chosen in set s, it is retained if all of the following hold, in this order:

#. Retention is on, s is a source, L is not itself a retained line, and no maintenance command or CAR entry, flush or discard runs. Nothing is retained from cycle 6 after the write that starts such a command until its ``MAINT_DONE`` is raised, and a decision within a few cycles of either end may go either way.
#. If s has valid pointers in slots below the limit, the one whose destination has the lowest current pressure (ties to the lower slot) is used when that pressure makes it a destination.
#. Otherwise, if a slot below the limit is free (the lowest free slot is used), the first of the four registered lowest sets that is not s, is not already a destination of s, and is currently a destination gets a new pointer. A pointer's count includes the line on its way to the destination, so a new pointer starts at 1.
#. The two-entry retention queue has room.

Otherwise L is evicted normally. A retained line is installed in its destination in a way of its own partition's current mask, never a locked way, with the usual victim choice, and the line it displaces is evicted, never retained itself. It keeps its partition, dirty state and poison. If no way qualifies, L is evicted and the count is returned. Evicting or invalidating a retained line decrements its pointer's count.

Search
^^^^^^

A request that misses its home set searches the destinations of the home set's valid pointers in slot order. A retained copy hits when its tag matches and its stored source set is the home set. ``CTRL.PROBE_PAR`` selects serial probing (the memory read is issued only after every probe has missed) or parallel probing (the memory read is issued at the home miss and discarded on a probe hit). Each serial probe adds at most 3 cycles to the miss. A hit on a retained copy is served in place and updates the destination's replacement state; the copy stays where it is.

One-slice tie-breaks
^^^^^^^^^^^^^^^^^^^^

A reference model of one slice needs these choices, all fixed above: invalid ways first, lowest number; the SRRIP and PLRU rules; pointer use by lowest destination pressure, then lowest slot; new pointers in the lowest free slot below the limit; the four lowest sets by pressure, then by set number; probes in slot order. The thresholds and the four lowest sets come from the last completed sweep. Sweeps run back to back from reset, and each one takes effect 5 cycles after its last read, with the ``SC_CFG.ALPHA`` that the slice held two cycles before it takes effect. A pressure change can therefore take up to 133 cycles to reach the thresholds; in a directed test, leave at least 140 idle cycles after a change of pressure.

Cache-as-RAM
------------

Before DRAM is trained, boot code can run from a window of cache locked as RAM. You set the window in ``CAR_CTRL`` (N = ``WAYS``, 1 to 16, and the CAR partition) and ``CAR_BASE``; the window is N x S x 32 KiB for S enabled slices, at a base aligned to the next power of two at or above that size. ``CAR_CMD.ENTER`` (legal only with the cache enabled) locks ways 0 to N-1 of every set of every enabled slice, removes every line of the window from the cache, evicts what those ways held, and presets every line of the window as a valid, dirty, zeroed line of the CAR partition in the locked ways. Each dirty copy that the entry removes or evicts is written back if memory-ready, as the block sees it (``STATUS.MEM_READY``), is high when that copy is removed, and is discarded otherwise. Memory-ready may rise during the entry, and a copy removed within a few cycles of the rise may go either way. When the preset finishes, ``STATUS.CAR_LIVE`` is set and ``IRQ_STATUS.MAINT_DONE`` is raised; the window is live only from then on. Entry must be started with the ports quiet.

While the window is live, accesses inside it hit and never cause memory traffic. Allocation never enters locked ways; an access outside the window whose partition's mask holds only locked ways takes the no-allocate path. Before memory-ready every access outside the live window gets SLVERR, and a miss inside the window (a line lost to an error) gets SLVERR too.

``CAR_CMD.EXIT`` ends CAR in the mode of ``CAR_CTRL.EXIT``, and may be given under live traffic:

==========  =================================================================
Mode        Effect
==========  =================================================================
keep        the locks are released at once; the window's lines become ordinary dirty lines
flush       every locked way is written back and invalidated, then unlocked
discard     every locked way is invalidated without write-back, then unlocked
==========  =================================================================

Flush and discard raise ``MAINT_DONE`` when done. Accesses to the window during a discard exit may return either the window's data or DRAM's.

Maintenance
-----------

``MAINT_CMD.OP`` is 1 for clean, 2 for invalidate and 3 for clean-and-invalidate. ``MAINT_CMD.SCOPE`` is 0 for an address range, 1 for a partition, 2 for one set and way of one slice (``MAINT_SEL.SLICE``) and 3 for the whole cache.

One maintenance command runs at a time: clean (write back dirty lines, keep them), invalidate (drop lines without write-back), or clean-and-invalidate, over an address range (``MAINT_START`` to ``MAINT_END``, inclusive, line granular), a partition (lines whose stored partition is ``MAINT_SEL.PART``), a set and way (``MAINT_SEL``), or all. Locked CAR ways are skipped while CAR is live. The command runs under traffic. When ``MAINT_DONE`` is raised after a clean or a clean-and-invalidate, every write acknowledged before the command was started and covered by its scope is in DRAM (its B received). After an invalidate or a clean-and-invalidate, no line of its scope acknowledged before the start remains in the cache. Lines that traffic brings in during the command may or may not be affected. A set/way command acts on the line that the way holds when the walker inspects it. A dirty line that an install displaces from that way before then is written back as a victim, and that write-back is in DRAM when ``MAINT_DONE`` is raised as well.

Errors
------

Data is protected by a (72,64) SECDED code per 8-byte word. A read that hits reads both 32-byte halves of the line and checks all eight words, whichever bytes its beats ask for. A single-bit error is corrected and counted. Every uncorrectable word is counted, and each 32-byte half that holds one counts as one error for the log. A beat returns SLVERR when the 16-byte slot of the line that it addresses holds an uncorrectable word, whatever the beat's size. An uncorrectable word poisons the line: a clean line is invalidated, also when no beat of the read returned SLVERR, and a dirty line keeps the uncorrectable pattern, stays poisoned when written partly, and is written back with AWUSER[0] set. A write that covers a whole poisoned word clears its poison.

Check bit j of a word is the parity of the data bits whose column has bit j set. Data bits 0 to 55 take as columns the 56 byte values with three bits set, in ascending order (0x07, 0x0B, 0x0D, 0x0E, 0x13 and so on), data bits 56 to 63 take 0x1F rotated left by 0 to 7 bits, and check bit j takes the column 1 << j. The syndrome (``ERR_LOC.SYNDROME``) is the recomputed check byte XOR the stored one. A syndrome equal to a data bit's column corrects that bit, a syndrome with one bit set is a check-bit error, and any other nonzero syndrome is uncorrectable. A poisoned word is stored with its check byte inverted, so it stays uncorrectable.

A partial write that hits reads both rows of the line and writes both back, the low row first, so an armed data injection lands on the low row. Every word it reads is checked like a word read for a requester: a corrected word is counted, and an uncorrectable word is counted and logged, also when the write covers that whole word and so clears its poison. A write that covers the whole line reads nothing and counts nothing.

A clean line is invalidated after a read that found an uncorrectable word in it, if the way still holds that line and the line is still clean. A read of the line accepted after that read has returned a beat from the line misses and fetches the line from DRAM. Reads accepted before that beat may hit the line and find the word again. A write to the line that is performed before the invalidation makes the line dirty, so the line stays in the cache, poisoned. A write accepted after that beat is performed after the invalidation. Only a read for a requester invalidates a line: a partial write reads the line too, but makes it dirty. A write that a secondary probe performs on a retained copy counts as such a write. A clean line that holds an uncorrectable word is never retained, because DRAM holds a good copy: when it is chosen as a victim it is dropped like any clean victim, and its pointer count is returned. The same rules apply to a retained copy, so a read of a clean retained copy that finds an uncorrectable word is the last to get SLVERR from it.

Tags carry parity, and their valid, retained, source and partition fields a SECDED code. A single flipped bit of these meta fields or of their code is corrected: the way still hits, and nothing is counted or logged. A tag error (a parity mismatch or an uncorrectable meta code) makes the way miss, invalidates it without write-back and is logged as uncorrectable. A retained copy that is invalidated this way counts its pointer down like any other, so the count stays exact after every tag error. A maintenance or CAR walk that inspects a way with a tag error handles it in the same way and never writes the line back, because its address cannot be trusted. A way whose tag check fails is never read out, written back or forwarded to a miss, also when a fill or a retention insert has chosen it as its victim, and the install still counts occupancy and the retained copy's pointer down. One flipped entry is one error: it is counted once and logged at most once, whichever of a lookup, a victim selection or a walk finds it first, and however many of them meet it before it is invalidated.

A memory read with RRESP not OKAY answers every read waiting for that line with SLVERR and installs nothing; written bytes merged into the miss go to DRAM as a strobed write. A write-back with BRESP not OKAY is logged.

The error log holds one uncorrectable or memory error (kind, slice, set, way, line address, syndrome), an overflow flag and saturating counts. No error is lost, however many arrive together: each one is counted, and each one that is not logged sets OVERFLOW. ``ERR_STATUS.KIND`` is 0 for an uncorrectable data word, 1 for a tag error, 2 for a memory read error and 3 for a memory write error.

An error is logged, and sets ``ERR_STATUS.VALID``, when VALID is clear. An error that arrives while VALID is set sets OVERFLOW and leaves the log unchanged. When several errors arrive together, one of them is logged and the others set OVERFLOW. The log fields (``ERR_STATUS.KIND``, ``ERR_LOC`` and ``ERR_ADDR``) keep the last logged error until the next one is logged, also after VALID is cleared. Every uncorrectable or memory error sets ``IRQ_STATUS.ERR``, whether it is logged or not. Corrected errors are only counted.

=============  ==================================================================
Kind           Logged fields
=============  ==================================================================
data word      slice, set and way where the line is held (for a retained copy, its
               destination set) and the line's own address; SYNDROME is the
               8-bit check syndrome of the lowest uncorrectable word of the 32-byte
               half that was read
tag            slice, set and way of the entry; line address from the stored tag
               and the entry's own set (for a retained copy, its destination set);
               SYNDROME bit 0 is the tag parity mismatch and bits 6:1 the meta code
               syndrome
memory read    slice and set of the line, way 0, its line address; SYNDROME is 2
               for any error response (SLVERR or DECERR)
memory write   slice and set of the line, way 0, its line address; SYNDROME holds
               BRESP
=============  ==================================================================

``ERR_COUNT.CORRECTED`` adds one for every corrected 8-byte word read from the data array, by any read (hits, victims and partial-write merges), and ``ERR_COUNT.UNCORRECTABLE`` adds one for every uncorrectable word read, every tag error, every memory write whose BRESP is not OKAY and every memory read with an error. A memory read counts once, whichever of its beats are in error. Both saturate at 0xFFFF.

Error injection flips bits of the next row stored after ``ERR_INJ`` is written with ARM set. With TAG clear, that is the next data row written in slice ``ERR_INJ.SLICE`` by any write (an install writes two rows, the low 32 bytes first). A data row holds the four 8-byte words of one half of a line in bits 255:0 (word w in bits 64w+63:64w) and their check bytes in bits 287:256 (word w's in bits 263+8w:256+8w). With TAG set, it is the next tag entry written in that slice, including an invalidation and an entry cleared by the initialization walk. Where one cycle writes several entries (the initialization walk clears the 16 ways of a set together), only the lowest-numbered way takes the flip. A tag entry is 46 bits: the tag in bits 45:21, its parity in bit 20, valid in bit 19, retained in bit 18, the source set in bits 17:9, the partition in bits 8:6 and the meta code in bits 5:0. BIT_A is flipped, and BIT_B as well when DOUBLE is set.

Registers
---------

Registers are 32 bits wide at word-aligned APB addresses. Every access completes in its first access cycle (PREADY high), except while the block leaves reset (Clock and reset). A read or write of an unmapped address, a write with PSTRB other than all ones, and a write of an illegal value return PSLVERR and change nothing; a read then returns zero. Reserved bits read as zero and ignore writes. Write-only registers and fields (``CAR_CMD``, ``MAINT_CMD.START`` and ``CNT_CLEAR``) read as zero. Writes to read-only registers are ignored and complete with OKAY. PPROT is ignored. Registers whose reset value is not given reset to zero, except ``STASHr_CFG``, which resets with HDR_LINES and NUM_BUFS at 1.

==========  ==================  ======  ==================================================
Address     Name                Access  Contents
==========  ==================  ======  ==================================================
0x000       ID                  RO      0x5054_4C43
0x004       VERSION             RO      0x0001_0000
0x008       CTRL                RW      control, below
0x00C       STATUS              RO      status, below
0x010       SC_CFG              RW      set cooperation, below
0x014       IRQ_STATUS          RW1C    [0] ERR, [1] MAINT_DONE
0x018       IRQ_ENABLE          RW      [0] ERR, [1] MAINT_DONE; reset 0
0x020+4n    PART_MASKn          RW      [15:0] way mask of partition n (0 to 7); reset 0xFFFF
0x040       CAR_CTRL            RW      [4:0] WAYS, [9:8] EXIT, [14:12] PART; reset WAYS 1
0x044       CAR_BASE_LO         RW      PA[31:0] of the window base; reset 0
0x048       CAR_BASE_HI         RW      [7:0] PA[39:32]; reset 0
0x04C       CAR_CMD             WO      [0] ENTER, [1] EXIT
0x060       MAINT_CMD           RW      [1:0] OP, [5:4] SCOPE, [8] START (WO), [31] BUSY (RO)
0x064       MAINT_START_LO      RW      PA[31:0]
0x068       MAINT_START_HI      RW      [7:0] PA[39:32]
0x06C       MAINT_END_LO        RW      PA[31:0]
0x070       MAINT_END_HI        RW      [7:0] PA[39:32]
0x074       MAINT_SEL           RW      [2:0] PART, [12:4] SET, [19:16] WAY, [21:20] SLICE
0x080+16r   STASHr_BASE_LO      RW      PA[31:0] of radio r's window (r = 0 to 2)
0x084+16r   STASHr_BASE_HI      RW      [7:0] PA[39:32]
0x088+16r   STASHr_CFG          RW      [1:0] BUF_SIZE, [7:4] HDR_LINES, [26:16] NUM_BUFS, [30:28] PART, [31] EN
0x100       ERR_STATUS          RW1C    [0] VALID, [1] OVERFLOW (both W1C), [4:2] KIND (RO)
0x104       ERR_LOC             RO      [1:0] SLICE, [12:4] SET, [19:16] WAY, [31:24] SYNDROME
0x108       ERR_ADDR_LO         RO      PA[31:0] of the line
0x10C       ERR_ADDR_HI         RO      [7:0] PA[39:32]
0x110       ERR_COUNT           RW      [15:0] corrected, [31:16] uncorrectable; saturating; any write clears
0x140       ERR_INJ             RW      [0] ARM (clears itself when done), [1] TAG, [3:2] SLICE, [4] DOUBLE
0x144       ERR_INJ_BITS        RW      [8:0] BIT_A, [24:16] BIT_B
0x200+16p   CNT_OCCUPANCYp      RO      lines held by partition p in all slices
0x204+16p   CNT_MISSESp         RO      home misses of partition p's allocating accesses
0x208+16p   CNT_HITSp           RO      home hits of partition p's accesses
0x280       CNT_RET_INSERTS     RO      lines retained
0x284       CNT_RET_HITS        RO      hits on retained copies
0x28C       CNT_CLEAR           WO      [0] clears every miss, hit and retention counter
==========  ==================  ======  ==================================================

Event counters are 32 bits and wrap. A read burst makes one line request for each line it touches (a WRAP read sends one for each line of its window, and a FIXED read sends one). A write burst makes one for each visit to a line (a WRAP write of more than one line that starts inside a line sends that line twice, and a FIXED write sends one per beat). Every line request that looks up its home set counts once, under its partition (AxUSER[2:0], or the window's partition for a stash header line): a home hit adds to ``CNT_HITSp``, and a home miss of an allocating access adds to ``CNT_MISSESp``, also when a retained copy then hits. A request that replays is counted when it is finally performed. An access is allocating when the cache is enabled, it is not a payload stash write, and its partition's mask holds a way that is not locked when it looks up its home set. A home miss of such an access counts also when its line later takes the no-allocate path because no way qualifies at install. A miss of any other access counts in no counter. ``CNT_RET_INSERTS`` counts retained lines installed in their destination, and ``CNT_RET_HITS`` counts accesses served from a retained copy. ``CNT_OCCUPANCYp`` is the number of valid lines whose stored partition is p, retained copies and CAR lines included, and is never cleared by ``CNT_CLEAR``.

CTRL
^^^^

=====  ===========  =====  ==============================================================
Bits   Field        Reset  Meaning
=====  ===========  =====  ==============================================================
0      ENABLE       0      cache enabled (allocation on)
2:1    SLICES       2      enabled slices: 0 one, 1 two, 2 four; 3 is illegal
3      POLICY       0      0 SRRIP, 1 tree-PLRU
4      RET_EN       0      retention on
5      PROBE_PAR    0      0 serial probes, 1 probes in parallel with the memory read
=====  ===========  =====  ==============================================================

A write that changes SLICES is legal only while ENABLE is 0, the written ENABLE is 0, and ``STATUS.EMPTY`` and ``STATUS.IDLE`` are both 1. Otherwise it returns PSLVERR and the whole write is dropped.

STATUS
^^^^^^

=====  ===========  ==============================================================
Bits   Field        Meaning
=====  ===========  ==============================================================
0      INIT_DONE    every slice has cleared its memories; the AXI ports accept
1      MEM_READY    synchronized memory-ready
2      IDLE         no request in flight anywhere in the block
3      EMPTY        no valid line in any slice
4      CAR_LIVE     a CAR window is live
5      CAR_BUSY     a CAR entry or exit walk is running
6      MAINT_BUSY   a maintenance command is running
=====  ===========  ==============================================================

SC_CFG
^^^^^^

=====  ===========  =====  ==============================================================
Bits   Field        Reset  Meaning
=====  ===========  =====  ==============================================================
5:0    ALPHA        13     alpha in 1/64 steps (13 is about 0.2)
10:8   SCT_LIMIT    4      pointer slots that may take new retentions, 0 to 4; above 4 is illegal
=====  ===========  =====  ==============================================================

Other rules
^^^^^^^^^^^

- ``PART_MASKn`` of zero is illegal.
- ``CAR_CTRL`` and ``CAR_BASE`` writes are legal only while CAR is neither live nor busy, and in ``CAR_CTRL`` WAYS must be 1 to 16 and EXIT 0 to 2. ``CAR_CMD.ENTER`` is legal only while CAR is neither live nor busy, the cache is enabled and the base is aligned; ``EXIT`` only while CAR is live and not busy; both bits together are illegal.
- ``MAINT_CMD`` with START is legal only while no command runs and OP is not 0. A set/way command with SLICE above the enabled slices is illegal.
- ``STASHr_CFG``: BUF_SIZE 0 to 3 gives 2, 4, 8 or 16 KiB; HDR_LINES must be 1 to 8 (64 to 512 bytes) and NUM_BUFS at least 1; a write setting EN is illegal unless the base is aligned to the buffer size, and a base write that would misalign an enabled window is illegal.
- ``ERR_INJ`` arms an injection on the next data row or tag entry written in the chosen slice from the tenth cycle after the write (Register writes below): bit BIT_A (and BIT_B when DOUBLE is set) of the stored row is flipped. ARM clears itself when the injection is done.
- ARM clears within 4 cycles after the flipped row or entry is written. A write is acknowledged before its data rows are written, so ARM can still be set for up to 16 cycles after ``STATUS.IDLE`` is set. To learn that an injection is done, you poll ARM, not IDLE.

Register writes
^^^^^^^^^^^^^^^

In this section cycle 0 is the access cycle that completes an APB write, and the register holds the new value from cycle 1. The ingress ports, the memory port, the maintenance controller, the error log and the counters use it from there. The slices take the configuration and the injection through a register of the register file and a register of their own, and form everything they derive from them in a stage of their own, so a write reaches every decision of a slice in cycle 4. A command register takes effect by its own handshake, which you follow in ``STATUS`` and ``IRQ_STATUS`` rather than by counting cycles.

=================================  ======================================================================
Register                           A write takes effect for
=================================  ======================================================================
``CTRL`` except ``SLICES``         every decision that a slice makes in cycle 4 or later
``CTRL.SLICES``                    line requests that the ports send in cycle 1 or later; the write is
                                   legal only on a disabled, empty and idle block
``SC_CFG.ALPHA``                   the first sweep whose thresholds are formed in cycle 5 or later
``SC_CFG.SCT_LIMIT``               retention decisions in cycle 4 or later
``PART_MASKn``                     installs whose tag write is in cycle 4 or later
``CAR_CTRL``, ``CAR_BASE``         the next ``CAR_CMD.ENTER``; the writes are legal only while CAR is
                                   neither live nor busy
``CAR_CMD.ENTER``                  ``STATUS.CAR_BUSY`` is set from cycle 1; the window is live when
                                   ``STATUS.CAR_LIVE`` is set and ``MAINT_DONE`` is raised
keep ``CAR_CMD.EXIT``              ``STATUS.CAR_LIVE`` is clear from cycle 1. ``STATUS.CAR_BUSY`` is
                                   set in cycles 1 and 2 only, so ``CAR_CTRL`` and ``CAR_BASE`` writes
                                   are refused in them. Bursts whose address is accepted in cycle 1 or
                                   later see no live window, and the slices release the locks for
                                   decisions in cycle 5 or later.
flush, discard ``CAR_CMD.EXIT``    ``STATUS.CAR_LIVE`` is clear and ``STATUS.CAR_BUSY`` set from cycle
                                   1; the ways are unlocked when ``MAINT_DONE`` is raised
``MAINT_CMD`` with START           ``STATUS.MAINT_BUSY`` is set from cycle 1 and the command runs with
                                   the values of ``MAINT_START``, ``MAINT_END`` and ``MAINT_SEL`` of
                                   cycle 1; it is done when ``MAINT_DONE`` is raised
``STASHr_BASE``, ``STASHr_CFG``    write bursts whose address is accepted in cycle 1 or later
``IRQ_ENABLE``, ``IRQ_STATUS``     the interrupt outputs from cycle 1
``ERR_STATUS``                     the log and the interrupt from cycle 1
``ERR_COUNT``                      the counts read zero from cycle 1 and count the errors that the slices
                                   and the memory port report from cycle 0 on
``ERR_INJ``                        rows and tag entries written in cycle 10 or later; until cycle 6 the
                                   done of an earlier arming is ignored
``ERR_INJ_BITS``                   the next arming of ``ERR_INJ``
``CNT_CLEAR``                      the counters read zero from cycle 1 and count the events that the
                                   slices report from cycle 1 on
=================================  ======================================================================

The status fields follow the block with a lag of their own. ``STATUS.INIT_DONE``, ``IDLE`` and ``EMPTY`` show a slice's state two cycles after the slice changes it, and ``IDLE`` and ``EMPTY`` also count every request, response, memory read and write-back between the slices and the rest of the block, so no line can be on its way while both are set.

Interrupts
----------

``o_irq_err`` is high while ``IRQ_STATUS.ERR`` and ``IRQ_ENABLE.ERR`` are both set, and ``o_irq_maint`` likewise for MAINT_DONE. Both are level outputs; you clear them by writing 1 to the status bit.

Concurrent accesses
-------------------

The block is linearizable per line: every line request to a line is performed at one point in the slice that owns it, and the slice performs requests to one line in the order it accepted them. From the ports this means:

- A read returns, for each byte, the value of the last write to that byte whose B was received before the read's AR was issued, unless another write to that byte was in flight (issued, B not yet received) at any time during the read, in which case the byte may hold the older value or any in-flight write's value.
- Two writes to one byte that are both in flight may land in either order. Writes from one port with the same AWID land in AW order. A write issued after the B of another lands after it.
- The lines of one burst are performed independently: a burst that spans lines is not atomic.
- A FIXED write burst's beats to one address land in beat order.
- A mask, policy or retention change takes effect for installs and decisions from the fourth cycle after the register write completes (Register writes); accesses in flight may follow either setting.
- A change of a stash window or of the CAR registers applies to every burst whose address is accepted after the register write completes.
- A slice-count change is refused unless the cache is disabled, empty and idle, so no line can be found in a slice the new hash does not select.

Memory-ready
------------

Before memory-ready, the block answers every access outside the live CAR window with SLVERR and issues nothing on the manager port. If memory-ready falls after rising, the manager port offers no new transfer (one already offered stays offered, as AXI4 requires) and new accesses outside the window get SLVERR again; transfers already accepted wait until it rises. Memory-ready should not fall while accesses are in flight.
