Kingsnake-LDPC interface specification
======================================

Kingsnake-LDPC reads 4 KiB-class codewords from NAND flash through the
channel sequencers, decodes them with quasi-cyclic LDPC decoders and writes the
corrected payload into buffer memory. You hand it a job descriptor for each
codeword and get back one completion for it. A read that fails to decode is
escalated inside the block, and the completion says whether the data was
corrected.

This document specifies everything seen at the ports and registers, and the
contract of each unit at its boundaries. A testbench or reference model written
from it must agree with the RTL bit for bit where a rule is marked exact.

Builds
------

One parameterized top, ``ks_ldpc``, is shipped as two builds. Both have the same
ports, because every struct is sized for the enterprise build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``ks_ldpc_ent``
     - ``ks_ldpc_cli``
   * - ``MAX_Z`` (largest lifting factor)
     - 256
     - 128
   * - ``NUM_HARD_DEC`` x lanes
     - 3 x 256
     - 1 x 128
   * - ``SOFT_LANES``
     - 128
     - 32
   * - ``HOST_CTX`` + ``MEMBER_CTX``
     - 256 + 8
     - 64 + 4
   * - ``NUM_SLOTS`` (staging plane slots)
     - 272
     - 80
   * - ``NUM_DIES``
     - 128
     - 32
   * - ``HEALTH_SETS`` (health table sets of four ways)
     - 1,024
     - 256
   * - Code profiles
     - 16
     - 16

A hard decoder has as many lanes as the build's largest Z. The block has one
clock, ``clk_i``, with a target of 425 MHz, and one active-low asynchronous
reset, ``rst_ni``.

Ports
-----

All struct types are defined in ``ks_pkg``. Every stream is valid-ready: a
transfer happens in a cycle where valid and ready are both high, and a source
must hold its payload stable while valid is high and ready is low.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``desc_valid_i``, ``desc_ready_o``, ``desc_i``
     - in
     - 1, 1, 171
     - Job descriptor stream (``desc_t``)
   * - ``cpl_valid_o``, ``cpl_ready_i``, ``cpl_o``
     - out
     - 1, 1, 94
     - Completion stream (``cpl_t``)
   * - ``paddr_i``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 requester side
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 completer side
   * - ``awid_o``, ``awaddr_o``, ``awlen_o``, ``awsize_o``, ``awburst_o``, ``awcache_o``, ``awprot_o``, ``awvalid_o``
     - out
     - 4, 64, 8, 3, 2, 4, 3, 1
     - AXI4 write address
   * - ``awready_i``
     - in
     - 1
     -
   * - ``wdata_o``, ``wstrb_o``, ``wlast_o``, ``wvalid_o``
     - out
     - 256, 32, 1, 1
     - AXI4 write data
   * - ``wready_i``
     - in
     - 1
     -
   * - ``bid_i``, ``bresp_i``, ``bvalid_i``
     - in
     - 4, 2, 1
     - AXI4 write response
   * - ``bready_o``
     - out
     - 1
     -
   * - ``freq_valid_o``, ``freq_ready_i``, ``freq_o``
     - out
     - 1, 1, 95
     - Flash read request stream (``flash_req_t``)
   * - ``fd_tvalid_i``, ``fd_tready_o``, ``fd_tdata_i``, ``fd_tlast_i``, ``fd_tuser_i``
     - in
     - 1, 1, 256, 1, 17
     - Flash data, AXI4-Stream (``flash_user_t`` on tuser)
   * - ``pdesc_valid_i``, ``pdesc_ready_o``, ``pdesc_i``
     - in
     - 1, 1, 119
     - Program descriptor stream (``prog_desc_t``)
   * - ``pcpl_valid_o``, ``pcpl_ready_i``, ``pcpl_o``
     - out
     - 1, 1, 50
     - Program completion stream (``prog_cpl_t``)
   * - ``arid_o``, ``araddr_o``, ``arlen_o``, ``arsize_o``, ``arburst_o``, ``arcache_o``, ``arprot_o``, ``arvalid_o``
     - out
     - 4, 64, 8, 3, 2, 4, 3, 1
     - AXI4 read address
   * - ``arready_i``
     - in
     - 1
     -
   * - ``rid_i``, ``rdata_i``, ``rresp_i``, ``rlast_i``, ``rvalid_i``
     - in
     - 4, 256, 2, 1, 1
     - AXI4 read data
   * - ``rready_o``
     - out
     - 1
     -
   * - ``preq_valid_o``, ``preq_ready_i``, ``preq_o``
     - out
     - 1, 1, 59
     - Program request stream (``prog_req_t``)
   * - ``pd_tvalid_o``, ``pd_tready_i``, ``pd_tdata_o``, ``pd_tlast_o``
     - out
     - 1, 1, 256, 1
     - Program data, AXI4-Stream
   * - ``refresh_valid_o``, ``refresh_ready_i``, ``refresh_o``
     - out
     - 1, 1, 70
     - Refresh request stream (``refresh_req_t``), see `Media health monitor`_
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level

The AXI4 master drives ``awid_o`` = 0, ``awsize_o`` = 5 (32 bytes),
``awburst_o`` = INCR, ``awcache_o`` = 0011 and ``awprot_o`` = 000. Its read
channels serve the program path (see `Program path`_).

Job descriptor
~~~~~~~~~~~~~~

.. list-table:: ``desc_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned unchanged in the completion
   * - ``die``
     - 7
     - Die of the codeword, below ``NUM_DIES``
   * - ``row``
     - 24
     - Row (page) address, passed to the channel sequencer
   * - ``cw_index``
     - 2
     - Codeword index within the page
   * - ``page_type``
     - 2
     - Page type (lower, middle, upper, top)
   * - ``profile``
     - 4
     - Code profile
   * - ``bucket``
     - 2
     - Retention bucket, used for the LLR lookup
   * - ``dest``
     - 64
     - Byte address of the payload in buffer memory, 32-byte aligned
   * - ``offsets``
     - 4 x 8
     - Initial read offsets in DAC steps, signed, offset 3 in the top byte
   * - ``stripe_width``
     - 6
     - 0 when the codeword belongs to no stripe, else 2 to 32 members
   * - ``member_index``
     - 5
     - Position of this codeword in its stripe
   * - ``stripe_first_die``
     - 7
     - Die of stripe member 0; member k lies on die ``stripe_first_die`` + k

Completion
~~~~~~~~~~

.. list-table:: ``cpl_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Tag of the descriptor
   * - ``status``
     - 3
     - ``status_e``: OK 0, ERASED 1, UNCORRECTABLE 2, DESC_ERROR 3, FLASH_ERROR 4, WRITE_ERROR 5
   * - ``step``
     - 3
     - ``step_e``: recovery step that produced the result (first read 0, history 1, retry 2, valley 3, soft read 4, soft decode 5, stripe 6, none 7)
   * - ``reads``
     - 4
     - Flash reads issued for the job
   * - ``iterations``
     - 8
     - Decoder iterations of the last decode
   * - ``corrected``
     - 16
     - Bits changed by the last decode, over the whole codeword
   * - ``offsets``
     - 4 x 8
     - Offsets of the last read
   * - ``syndrome_weight``
     - 12
     - Final syndrome weight of the last decode when it failed, else 0

Field values by status:

.. list-table::
   :header-rows: 1

   * - Status
     - ``step``
     - ``reads``
     - ``iterations``, ``corrected``
     - ``offsets``
     - ``syndrome_weight``
   * - OK
     - step of the successful decode
     - reads issued
     - of the successful decode
     - of the read that was decoded
     - 0
   * - UNCORRECTABLE
     - step of the last decode
     - reads issued
     - of the last decode
     - of the last read
     - final weight of the last decode
   * - ERASED
     - first read
     - 1
     - 0
     - of the read
     - 0
   * - FLASH_ERROR
     - step of the failing read
     - reads issued
     - 0
     - of the failing read
     - 0
   * - WRITE_ERROR
     - step of the decode whose write failed
     - reads issued
     - of that decode
     - of that read
     - 0
   * - DESC_ERROR
     - none
     - 0
     - 0
     - 0
     - 0

Completions leave in the order in which jobs finish, not in descriptor order.
Every accepted descriptor produces exactly one completion.

Flash read request
~~~~~~~~~~~~~~~~~~

.. list-table:: ``flash_req_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``read_tag.ctx``
     - 9
     - Context of the job
   * - ``read_tag.seq``
     - 4
     - Read sequence number of the context
   * - ``die``, ``row``, ``cw_index``, ``page_type``
     - 7, 24, 2, 2
     - From the descriptor (a stripe member uses its own die)
   * - ``offsets``
     - 4 x 8
     - Signed read-threshold offsets in DAC steps
   * - ``strobes``
     - 3
     - 1 for a hard read, 3 or 7 for a soft read
   * - ``spacing``
     - 4
     - DAC steps between strobes of a soft read, 0 for a hard read
   * - ``plane_beats``
     - 8
     - Length of each plane in beats, ceil(``nb`` x Z / 256)

The read sequence number of a context advances by one, modulo 16, before every
read that the context issues, across jobs. Reset clears it to 0, so the first
read of a context after reset carries 1.

Flash data
~~~~~~~~~~

A read returns ``strobes`` planes. Each plane is ``plane_beats`` beats of 256
bits, the last beat flagged by ``fd_tlast_i``. ``fd_tuser_i`` carries
``flash_user_t``: the read tag, the plane index (0 to ``strobes`` - 1) and an
error flag. The planes of one read arrive in plane order, and the beats of a
plane in order. Beats of different reads may interleave at any beat.

A failing read is answered with one error beat, a beat with the error flag and
``fd_tlast_i`` set, whose data and plane index are ignored. A beat with the
error flag ends the read even without ``fd_tlast_i``. No beat of that read follows it.
Beats of the read sent before the error beat are kept until the read ends.

A plane whose ``fd_tlast_i`` arrives before beat ``plane_beats`` - 1, or that
runs past ``plane_beats`` beats, is a wrong-length plane. Beats past the
expected length are dropped. The read ends when every plane has seen its
``fd_tlast_i`` or when an error beat arrives.

The block drops, and records in the error log, a beat whose read tag is not the
context's current read (``ErrStaleBeat``) or whose context has no open read or
whose plane index is not expected (``ErrUnexpectedBeat``). Beats of a read that
the block has abandoned (see `Reset and read timeout`_) are dropped without a
log entry.

Code and data format
--------------------

A code profile has ``mb`` block rows (1 to 12), ``nb`` block columns (``mb`` + 1
to 152) and a lifting factor Z, a multiple of 16 from 32 to the build's
``MAX_Z``. The codeword has N = ``nb`` x Z bits and the payload K = ``kb`` x Z
bits, with ``kb`` = ``nb`` - ``mb``. Block column c holds codeword bits c x Z to
c x Z + Z - 1, and the first ``kb`` block columns are the payload.

A circulant (r, c, s) with 0 <= s < Z connects check r x Z + k to codeword bit
c x Z + ((k + s) mod Z), for k = 0 to Z - 1. The syndrome of a word x is

   S[r x Z + k] = XOR over the circulants (r, c, s) of row r of x[c x Z + ((k + s) mod Z)]

and x is a codeword when every syndrome bit is zero. The syndrome weight is the
number of ones in S (at most 12 x 256 = 3,072).

Codeword bit i travels in bit i mod 256 of beat i / 256 of a plane. A plane is
ceil(N / 256) beats, and bits N and above of the last beat are padding that the
block ignores. Payload bit i likewise leaves in bit i mod 256 of AXI beat
i / 256. Payload byte j is bits 8j to 8j + 7, least significant bit first, so
byte j of an AXI beat is ``wdata_o[8j+7:8j]``.

The payload is K / 8 bytes. Its last four bytes hold the zlib CRC-32
(reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF) of the
bytes before them, least significant byte first.

Code profiles
-------------

The block holds 16 profiles. A profile is written through the profile load
window, and a descriptor may use it once it is valid.

Load procedure
~~~~~~~~~~~~~~

1. Write ``PROF_GEOM`` with ``mb``, ``nb`` and Z.
2. Write ``PROF_CMD`` with the profile number and the OPEN command. The open
   is refused, with PSLVERR and an error log entry, when the profile's use
   count is not zero (``ErrProfileBusy``), when another load is open
   (``ErrProfileState``), or when the geometry is outside the limits above
   (``ErrProfileGeometry``). A refused open changes nothing. An accepted open
   marks the profile not valid, clears its circulants and advances its load
   generation by one (modulo 256).
3. Write each nonzero circulant to ``PROF_ENTRY``, grouped by block row in
   ascending row order. The order of the entries within a row is kept in the
   profile, but it changes neither the results nor the speed of a decode,
   because the soft decoder sets its own processing order.
4. Write ``PROF_CMD`` with COMMIT. The profile becomes valid.

Each ``PROF_ENTRY`` write is checked. An entry is refused, with PSLVERR and an
error log entry, when no load is open (``ErrProfileState``), when its row,
column or shift is outside the geometry (``ErrProfileEntry``), when its row is
lower than the previous entry's row (``ErrProfileOrder``), when its row is more
than one above the previous entry's row, or the first entry's row is not 0, so
that a block row would be empty (``ErrProfileEmptyRow``), or when the same row
and column were already given (``ErrProfileDuplicate``). A refused entry puts
the open load in the failed state. COMMIT is refused with PSLVERR when the load has
failed (``ErrProfileState``) or when the last entry's row is not ``mb`` - 1
(``ErrProfileEmptyRow``). After a refused COMMIT, or at any time while a load
is open, ABORT closes the load and leaves the profile not valid. A failed load
stays open until ABORT.

Further rules of the load window:

* An entry written to a failed load is still checked, and only a refused entry
  sets the failed state.
* An entry written while no load is open is refused with ``ErrProfileState``
  and changes nothing else. ``PROF_STATUS`` keeps the fields of the last load,
  and its failed bit, which is set only while a load is open, stays clear.
* COMMIT and ABORT ignore the profile field. A ``PROF_CMD`` with command 0, and
  an ABORT or COMMIT with no load open, are refused with ``ErrProfileState``.
* A COMMIT with no entries is refused with ``ErrProfileEmptyRow`` and info 0.
* After COMMIT or ABORT, ``PROF_STATUS`` keeps the profile number and entry
  count of the last load. OPEN and ABORT clear the failed bit.

A block column with no circulant is allowed. Its bits are never checked and
never flipped.

Use counts and the open of a profile in use
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every accepted descriptor acquires its profile, which raises the profile's use
count by one, and the job releases it when its completion is queued. A
descriptor whose profile is not valid, or is open for loading, is completed
with DESC_ERROR and acquires nothing.

A descriptor's acquire and a ``PROF_CMD`` OPEN meet in one arbiter in the
profile unit, which serves one of them per cycle. When both arrive in the same
cycle the acquire is served first, so the descriptor is accepted and the open is
refused as busy. Otherwise whichever reaches the arbiter first is served first:
an open served first makes the descriptor a DESC_ERROR, and an acquire served
first makes the open fail.

LLR table
~~~~~~~~~

The LLR table holds a 5-bit signed channel value for every (profile, page type,
retention bucket, strobe count, soft index). The strobe count selects one of two
sets of entries: soft index 0 to 3 for three strobes and 0 to 7 for seven
strobes. It is written and read through ``LLR_ADDR`` and ``LLR_DATA``. The
soft decoder reads the eight entries of one (profile, page type, bucket, strobe
count) in a single access, as described under `Profile and LLR tables
(ks_profile)`_. The LLR adaptation unit writes the sets of the profiles that you
select (see `LLR adaptation`_). Reset clears every entry to 0.

Register map
------------

Registers are 32 bits wide at word-aligned addresses of the APB window.
Reserved bits read 0 and ignore writes. ``pstrb_i`` is ignored, so every write
writes the whole register. ``pprot_i`` is ignored. The slave answers every
access with ``pready_o`` after at least one wait state, and after exactly two
for a register held in the register file. An access to an address not listed
here ends with PSLVERR and logs ``ErrApbUnmapped``. A write to a read-only register ends with PSLVERR and logs
``ErrApbReadOnly``. A write of a value that a register refuses ends with
PSLVERR, logs ``ErrApbValue`` and changes no field of the register. An address
that is not a multiple of four is unmapped.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B534C44
     - Block identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010003
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CAP0``
     - RO
     - build
     - 8:0 ``MAX_Z``, 15:12 ``NUM_HARD_DEC``, 31:16 ``SOFT_LANES``
   * - 0x00C
     - ``CAP1``
     - RO
     - build
     - 9:0 ``HOST_CTX``, 15:12 ``MEMBER_CTX`` / 4, 25:16 ``NUM_SLOTS``
   * - 0x010
     - ``CAP2``
     - RO
     - build
     - 8:0 ``NUM_DIES``, 20:16 profiles (16), 24 ``PROGRAM``: the program path is present (1), 25 ``HEALTH``: the media health monitor is present (1), 26 ``ADAPT``: the LLR adaptation unit is present (1)
   * - 0x014
     - ``CONTROL``
     - RW
     - 0x00000001
     - 0 ``ENABLE``: descriptors and program descriptors are accepted while set
   * - 0x018
     - ``STATUS``
     - RO
     - 0
     - 9:0 host contexts off the free list, held ones included, 25:16 host and member contexts held after a read timeout until the read ends
   * - 0x01C
     - ``SLOT_STATUS``
     - RO
     - build
     - 9:0 free staging slots
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 error log entry added, 1 error log overflow
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x040
     - ``PROF_CMD``
     - WO
     - 
     - 3:0 profile, 9:8 command (1 OPEN, 2 COMMIT, 3 ABORT). Reads return 0
   * - 0x044
     - ``PROF_GEOM``
     - RW
     - 0
     - 3:0 ``mb``, 15:8 ``nb``, 24:16 Z
   * - 0x048
     - ``PROF_ENTRY``
     - WO
     - 
     - 3:0 block row, 15:8 block column, 23:16 shift. Reads return 0
   * - 0x04C
     - ``PROF_STATUS``
     - RO
     - 0
     - 3:0 open profile, 4 load open, 5 load failed, 26:16 entries accepted
   * - 0x050
     - ``PROF_VALID``
     - RO
     - 0
     - 15:0 profile valid, 31:16 profile use count not zero
   * - 0x054
     - ``PROF_ENCODABLE``
     - RO
     - 0
     - 15:0 profile encodable (see `Encodable profiles`_)
   * - 0x060
     - ``LLR_ADDR``
     - RW
     - 0
     - 11:0 index {profile, page type, bucket, seven strobes, soft index}
   * - 0x064
     - ``LLR_DATA``
     - RW
     - 0
     - 4:0 signed value at ``LLR_ADDR``. A write stores it and advances ``LLR_ADDR`` by one
   * - 0x080
     - ``HARD_CTRL``
     - RW
     - 0x00000010
     - 7:0 iteration limit of the hard decoder
   * - 0x084
     - ``HARD_THRESH0``
     - RW
     - 0x87654322
     - Threshold for column degree d = 1 to 8 in bits 4d - 1 : 4d - 4
   * - 0x088
     - ``HARD_THRESH1``
     - RW
     - 0x0000CBA9
     - Threshold for column degree d = 9 to 12 in bits 4(d - 8) - 1 : 4(d - 8) - 4
   * - 0x08C
     - ``SOFT_CTRL``
     - RW
     - 0x00000B14
     - 7:0 iteration limit of the soft decoder, 12:8 normalization factor N (the factor is N / 16). N above 16 is refused with PSLVERR and ``ErrApbValue``
   * - 0x090
     - ``ERASED_THRESH``
     - RW
     - 0x00000100
     - 15:0 a hard plane with at most this many zeros is an erased page
   * - 0x094
     - ``READ_TIMEOUT``
     - RW
     - 0x000003E8
     - 23:0 read timeout in units of 1,024 cycles, 0 disables it
   * - 0x098
     - ``SLOT_RESERVE``
     - RW
     - 0x00080008
     - 8:0 slots reserved for recovery reads, 24:16 slots reserved for stripe-member reads. A write whose two fields add up to more than ``NUM_SLOTS`` - 3 is refused with PSLVERR and logs ``ErrApbValue``, so a whole read always fits in the unreserved slots
   * - 0x0A0
     - ``READ_BUDGET``
     - RW
     - 0x0000000C
     - 3:0 most reads of one job, 1 to 12. Other values are refused with PSLVERR and ``ErrApbValue``
   * - 0x0A4
     - ``RETRY_COUNT``
     - RW
     - 0x00000008
     - 3:0 retry table entries tried, 0 to 8. Larger values are refused with PSLVERR and ``ErrApbValue``
   * - 0x0A8
     - ``VALLEY_CTRL``
     - RW
     - 0x00010208
     - 3:0 ``VALLEY_MAX``, most valley reads of one job; 15:8 ``STEP``, DAC steps of one move, 1 to 127 (0 or above 127 is refused with PSLVERR and ``ErrApbValue``); 16 ``SCORE``, 0 initial syndrome weight, 1 ones balance
   * - 0x0AC
     - ``VALLEY_RANGE``
     - RW
     - 0x00003FC0
     - 7:0 ``OFFSET_MIN`` and 15:8 ``OFFSET_MAX``, signed, the range of every offset of a valley read. A write with ``OFFSET_MIN`` above ``OFFSET_MAX`` is refused with PSLVERR and ``ErrApbValue``
   * - 0x0B0
     - ``RECOVERY_PER_DIE``
     - RW
     - 0x00000004
     - 3:0 most host contexts of one die in recovery at once, 1 to 15. Zero is refused with PSLVERR and ``ErrApbValue``
   * - 0x0B4
     - ``SOFT_READ``
     - RW
     - 0x00000207
     - 2:0 strobes of a soft read, 3 or 7 (other values are refused with PSLVERR and ``ErrApbValue``); 11:8 spacing in DAC steps
   * - 0x0C0
     - ``TRACKER_CTRL``
     - RW
     - 0x00000001
     - 0 ``ENABLE``; 1 ``CLEAR``, write 1 to invalidate every entry, reads 0. A write with ``CLEAR`` set also writes ``ENABLE``
   * - 0x0C4
     - ``TRACKER_SPLIT``
     - RW
     - 0x0000030A
     - 4:0 ``WL_BITS`` (0 to 23), 12:8 ``GROUP_SHIFT`` (0 to ``WL_BITS``). Other values are refused with PSLVERR and ``ErrApbValue``
   * - 0x0C8
     - ``TRACKER_STATUS``
     - RO
     - 0
     - 0 ``BUSY``, a clear is running
   * - 0x0D0 to 0x0EC
     - ``HEALTH_*``
     - 
     - 
     - Media health monitor, see `Health registers`_
   * - 0x100 to 0x17C
     - ``RETRY_TABLE``
     - RW
     - 0
     - Entry e of page type p at 0x100 + 4 x (8p + e): offset i, signed, in bits 8i + 7 to 8i
   * - 0x180 to 0x1A4
     - ``ADAPT_*``
     - 
     - 
     - LLR adaptation, see `Adaptation registers`_
   * - 0x200
     - ``ERRLOG_DATA``
     - RO, pop
     - 0
     - Oldest entry, 7:0 code and 31:8 info. A read removes it. Reads 0 when empty
   * - 0x204
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - 5:0 entries held (at most 32), 31:16 entries lost since the last read of this register, which clears the count
   * - 0x300 to 0x3F0
     - ``STAT_*``
     - RO, ``STAT_CLEAR`` WO
     - 0
     - Statistics counters, see `Statistics`_

``irq_o`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both
set. Writes to ``CONTROL``, ``HARD_*``, ``ERASED_THRESH``, ``READ_TIMEOUT`` and
``SLOT_RESERVE`` may come at any time. A hard decoder takes its settings when it
starts a frame, staging applies a new reserve to later reservations, and a new
timeout applies to reads not yet timed out. Writes to the soft decoder,
recovery, retry table and tracker registers may also come at any time, and
each unit applies them as its own section states.

``PROF_CMD``, ``PROF_GEOM``, ``PROF_ENTRY``, ``PROF_STATUS``, ``PROF_VALID``,
``PROF_ENCODABLE``, ``LLR_ADDR`` and ``LLR_DATA`` accesses are completed by the profile unit, so
they take a few more wait states. Two cases take longer, because the profile
unit clears a table first. The first ``LLR_DATA`` access after reset waits for
the LLR table to be cleared, up to 520 cycles. The first ``PROF_ENTRY`` after an
OPEN waits for the profile's column map to be cleared, up to ``nb`` + 4 cycles.
The APB bus is held meanwhile. ``ADAPT_BIN_ADDR`` and ``ADAPT_BIN_DATA``
accesses are completed by the adaptation unit, and an ``ADAPT_BIN_DATA`` read
waits while the unit's bins are busy (see `Adaptation timing`_). An
``LLR_DATA`` access can also wait for one adapted set write, up to four cycles.

Statistics
~~~~~~~~~~

Every counter is 32 bits, saturates at its largest value (0xFFFFFFFF) and is
cleared by reset or by writing 1 to bit 0 of ``STAT_CLEAR``. A write of 0 to
that bit clears nothing. The clear is applied at the clock edge at which
``pready_o`` rises for the ``STAT_CLEAR`` write. An increment that reaches a
counter at the same edge is lost to the clear, and every later increment is
counted. The register file's section states which events reach the counters
at that edge. A completion, flash request, program completion or refresh
handshake two cycles before the cycle in which ``pready_o`` is high for the
``STAT_CLEAR`` write, or later, is counted after the clear, and an earlier one
is cleared.

A sum counter adds the whole value of each result and saturates when the sum
would pass the largest value. A soft read request is counted in both
``STAT_READS`` and ``STAT_SOFT_READS``. Addresses from 0x300 to 0x3FC that
name no counter, such as 0x318, 0x33C or 0x37C, are unmapped.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
     - Counts
   * - 0x300 + 4s
     - ``STAT_CPL``
     - Completions with status s (0 to 5), at the completion handshake
   * - 0x320 + 4k
     - ``STAT_STEP``
     - OK completions whose step is k (0 to 6)
   * - 0x340
     - ``STAT_READS``
     - Flash read requests, at the request handshake
   * - 0x344
     - ``STAT_SOFT_READS``
     - Flash read requests with more than one strobe
   * - 0x348, 0x34C
     - ``STAT_HARD_ITER``, ``STAT_HARD_CORR``
     - Sums of iterations and corrected bits of hard decoder results
   * - 0x350, 0x354
     - ``STAT_SOFT_ITER``, ``STAT_SOFT_CORR``
     - Sums of iterations and corrected bits of soft decoder results
   * - 0x358
     - ``STAT_REBUILDS``
     - Stripe rebuilds that ended OK
   * - 0x35C, 0x360
     - ``STAT_TRACKER_HITS``, ``STAT_TRACKER_MISSES``
     - Tracker lookups answered hit, and miss
   * - 0x364
     - ``STAT_TIMEOUTS``
     - Read timeouts
   * - 0x370 + 4s
     - ``STAT_PROG_CPL``
     - Program completions with status s (0 to 2), at the completion handshake
   * - 0x380, 0x384
     - ``STAT_REFRESH_RD``, ``STAT_REFRESH_RET``
     - Refresh requests with reason READ_DISTURB, and RETENTION, at the refresh handshake
   * - 0x388
     - ``STAT_REFRESH_LOST``
     - Refresh requests lost with an evicted entry or dropped by a clear of the monitor
   * - 0x38C
     - ``STAT_ERASES``
     - Accepted ``HEALTH_ERASE`` writes, in the cycle before ``pready_o`` is high
   * - 0x390
     - ``STAT_ADAPT_FRAMES``
     - Frames added to the adaptation bins, at the bin write
   * - 0x394
     - ``STAT_ADAPT_DROPPED``
     - Counted frames dropped (see `Verdicts`_), a sum counter of up to five a cycle
   * - 0x398
     - ``STAT_ADAPT_UPDATES``
     - Adaptation updates, when each starts
   * - 0x3F0
     - ``STAT_CLEAR``
     - Write only, reads 0

Error log
~~~~~~~~~

The error log is a FIFO of 32 entries. When it is full a new entry is lost and
counted in ``ERRLOG_STATUS``, whose lost count stops at its largest value
(0xFFFF). Units report at most one entry per cycle each. Entries reported in the
same cycle are logged in this order: intake, staging, profile unit, recovery
sequencer, post-decode check, stripe rebuild, encoder and last the register
file's own APB entries. When the log has room for only some of them, the first in that
order are kept.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Info (bits 23:0)
   * - 0x01
     - ``ErrStaleBeat``
     - read tag of the beat (12:0)
   * - 0x02
     - ``ErrUnexpectedBeat``
     - read tag (12:0), plane index (15:13)
   * - 0x03
     - ``ErrPlaneLength``
     - read tag (12:0), plane index (15:13)
   * - 0x04
     - ``ErrFlashResponse``
     - read tag (12:0)
   * - 0x05
     - ``ErrReadTimeout``
     - read tag (12:0)
   * - 0x06
     - ``ErrWriteResponse``
     - context (8:0), bresp (17:16)
   * - 0x07
     - ``ErrDescriptor``
     - descriptor tag (15:0), cause (18:16): 1 profile, 2 die, 3 alignment, 4 stripe, 5 not encodable; program descriptor (19)
   * - 0x08
     - ``ErrStripeMembers``
     - context of the stripe job (8:0)
   * - 0x09
     - ``ErrRebuildCrc``
     - context of the stripe job (8:0)
   * - 0x0A
     - ``ErrProgRead``
     - program tag (15:0), ``rresp_i`` of the first failing beat (17:16)
   * - 0x10
     - ``ErrProfileBusy``
     - profile (3:0)
   * - 0x11
     - ``ErrProfileGeometry``
     - ``PROF_GEOM`` bits 23:0 as written, less bit 24 of Z
   * - 0x12
     - ``ErrProfileEntry``
     - ``PROF_ENTRY`` bits 23:0
   * - 0x13
     - ``ErrProfileDuplicate``
     - ``PROF_ENTRY`` bits 23:0
   * - 0x14
     - ``ErrProfileOrder``
     - ``PROF_ENTRY`` bits 23:0
   * - 0x15
     - ``ErrProfileEmptyRow``
     - ``PROF_ENTRY`` bits 23:0, or the last row for a COMMIT
   * - 0x16
     - ``ErrProfileState``
     - command or entry bits 23:0
   * - 0x20
     - ``ErrApbUnmapped``
     - address (11:0), write (12)
   * - 0x21
     - ``ErrApbReadOnly``
     - address (11:0)
   * - 0x22
     - ``ErrApbValue``
     - address (11:0)

Job flow
--------

A descriptor is accepted when ``desc_ready_o`` is high. The intake validates it
and acquires its profile. A valid descriptor takes a free host context. The
recovery sequencer looks the job's key up in the threshold tracker, and the
first read is made as a hard read (one strobe) at the tracker's offsets on a
hit, else at the descriptor's. A staging slot is reserved for it before the
read request leaves, and the read joins its die's queue. Reads leave
round-robin across dies with a pending read, oldest first within a die.

When the plane has arrived, the job ends as ERASED if the plane holds at most
``ERASED_THRESH`` zeros among its N codeword bits. Nothing is written. Otherwise
it is decoded by one of the hard decoders. A decode that converges streams its
payload to the post-decode check, which computes the CRC while the AXI master
writes the payload to ``dest``. Once every write response of the payload has
returned, the job completes OK when the CRC matches and no response was an
error. A decode that fails, or a payload whose CRC does not match, starts the
escalation of `Recovery escalation`_. Every recovery read is decoded, and the
first one that succeeds completes the job OK with the step that made it. When
every step has failed, a job that names a stripe is rebuilt from its stripe
(see `Stripe rebuild (ks_stripe)`_), and any other job completes UNCORRECTABLE.

The AXI master writes a payload in INCR bursts of at most 16 beats that never
cross a 4 KiB boundary. Every beat has all strobes set except the last beat of a
payload that is not a multiple of 32 bytes, whose strobes cover the payload's
remaining bytes only. It has up to 16 bursts outstanding and uses one write ID,
so responses return in order. Write data may be sent before its address, as
AXI4 allows, so the slave must accept W beats ahead of AW. Data is written as it is checked, so a failed
attempt leaves data in buffer memory. The completion is the only verdict.

A job's context and its profile use are released when its completion has been
queued and no read of the job is outstanding.

Errors and their outcomes
-------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Profile not valid or open for loading
     - DESC_ERROR, ``ErrDescriptor`` cause 1
   * - ``die`` >= ``NUM_DIES``
     - DESC_ERROR, cause 2
   * - ``dest`` not a multiple of 32
     - DESC_ERROR, cause 3
   * - ``stripe_width`` of 1 or above 32, ``member_index`` >= ``stripe_width``, or ``stripe_first_die`` + ``stripe_width`` - 1 >= ``NUM_DIES`` when ``stripe_width`` is not 0
     - DESC_ERROR, cause 4
   * - Error beat on any read of the job
     - FLASH_ERROR once the error beat has arrived, ``ErrFlashResponse``
   * - Wrong-length plane on any read of the job
     - FLASH_ERROR once every plane of the read has ended, ``ErrPlaneLength``
   * - No end of a read of the job within ``READ_TIMEOUT``
     - FLASH_ERROR at the timeout, ``ErrReadTimeout``. The context is held until the read ends
   * - Error response (SLVERR or DECERR) to a payload write
     - WRITE_ERROR after the payload's last response, ``ErrWriteResponse``
   * - Plane with at most ``ERASED_THRESH`` zeros
     - ERASED, nothing written
   * - Decode fails, or CRC of the decoded payload does not match, at the last recovery step
     - UNCORRECTABLE with the final syndrome weight of the last decode (0 when it converged and the CRC failed)
   * - Stripe rebuild fails (a second failing member, or a rebuilt payload whose CRC does not match)
     - UNCORRECTABLE, ``ErrStripeMembers`` or ``ErrRebuildCrc``

The causes of DESC_ERROR are checked in the order of the table, and the first
that applies is logged.

A job that names a stripe never completes FLASH_ERROR or, after a failed
decode, UNCORRECTABLE by itself. A flash error, wrong-length plane or timeout
on any of its reads, or the failure of its last recovery step, hands the job to
stripe rebuild instead, and the rebuild decides the outcome. A job whose
outcome stripe rebuild decided completes with ``step`` = stripe (6), ``reads``
= the reads of the job itself, ``iterations``, ``corrected`` and
``syndrome_weight`` = 0, and ``offsets`` of the job's last read. Its status is
OK when the rebuilt payload was written with a matching CRC, WRITE_ERROR on a
write response error, and UNCORRECTABLE otherwise.

A write error on a payload whose CRC did not match also completes WRITE_ERROR.

Reset and read timeout
~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` resets the whole block, which is one reset domain. It is released
through a synchronizer inside the top, so the block leaves reset two cycles
after ``rst_ni`` rises. Reset discards every job, profile, LLR entry, error log
entry and register setting. While reset is asserted, and until the logic behind
each port has left reset, ``desc_ready_o``, ``fd_tready_o``, ``cpl_valid_o``,
``freq_valid_o``, ``awvalid_o``, ``wvalid_o``, ``bready_o``, ``pready_o``,
``pdesc_ready_o``, ``pcpl_valid_o``, ``arvalid_o``, ``rready_o``,
``preq_valid_o``, ``pd_tvalid_o`` and ``refresh_valid_o`` are low. A descriptor, program
descriptor or APB access presented in the first cycle after reset waits until
it is accepted. An APB access presented before the block has left reset is
taken in the cycle in which the block leaves reset, and its wait states count
from there, so an access to a register held in the register file whose setup
phase is in the cycle in which ``rst_ni`` rises gets three wait states.

The channel sequencers' queue of this block's reads and the AXI write path are
in the block's reset domain. When the block is reset, the channel sequencers
drop every read of this block that has not been fully returned, and the AXI
path drops every write burst in flight, so no beat or response issued before a
reset arrives after it. The channel sequencers' queue of this block's program
requests and the AXI read path are in the same domain. A reset discards every
program job. The channel sequencers drop every program request and every
plane that they have not taken whole, and the AXI path drops every read burst
in flight, so no R beat of a burst requested before a reset arrives after it.

A read times out when it has not ended after more than ``READ_TIMEOUT`` whole
periods of 1,024 cycles from its request handshake. The timeout is detected by
a sweep over the contexts, so it fires between ``READ_TIMEOUT`` x 1,024 + 1
and (``READ_TIMEOUT`` + 1) x 1,024 + ``HOST_CTX`` + ``MEMBER_CTX`` + 8 cycles
after the handshake.

A read that ends inside that window is decided by whichever the block sees
first. When the end of the read is seen first, the job ends by the read's
outcome. When the timeout is seen first, the job ends FLASH_ERROR. Staging
logs a wrong-length plane or an error beat when it sees it, and recovery logs
``ErrReadTimeout`` when it takes the timeout, so for a faulty read that ends
inside the window the log holds the read's own cause, ``ErrReadTimeout`` or
both.

When the read timeout fires, the job ends FLASH_ERROR and its slots are
released, but its context stays off the free list until the read's last plane
or error beat arrives. Beats of such an abandoned read are dropped. A context
held this way is counted in ``STATUS``. A read that never ends holds its context
until reset. This keeps a late plane from being taken as the read of a later
job on the same context, whose read tag could match.

Read throughput
---------------

The hard decoders set the read rate of the enterprise build. Each of the three
holds two frame sets, so it loads the next frame and sends the payload of the
last one while it decodes. Frames wait in one dispatch queue and go to
whichever decoder has a set free. An iteration takes one cycle for each block
column of degree 4 or less and about 8 cycles more to fold the flips into the
syndrome, which is 160 cycles for a Z = 256 profile of 152 block columns.

9 GB/s of payload at ``kb`` = 140 and Z = 256 is one completion every 211
cycles at 425 MHz, so the three decoders have 634 decoder cycles for each
completion. A completion costs every hard decode of its job and not only the
one that succeeded. A frame whose first decode fails at the iteration limit is
read again and decoded again, so its failed decode counts too. The iteration
count of a completion is that of its last decode only.

In the top-level ``throughput`` test the decoders are the only limit
(`Measured read path`_). Every context is held and about 100 planes
wait for a decoder throughout its window, while the flash data input is busy
three quarters of the time and no read waits for a slot. The decoders decode
in about 97 % of the cycles. They spend the rest waiting for the next set's
load after a frame of one iteration, or for the previous payload to leave the
other set. So the rate is the decoder cycles that each completion takes.

About 5 % of the first decodes fail at the reset limit of 16 iterations, and
these failed decodes would take a fifth of the decoder cycles. Every failed
decode that the test saw on seeds 131 and 132 had entered a cycle of two words,
on average by its seventh iteration, and then flipped the same bits back and
forth up to the limit. The decoder ends such a frame as soon as the outcome is
known (`Hard decoder (ks_hard_dec)`_), with the same result, and this makes the
difference between the two columns of the table.

Measured read path
~~~~~~~~~~~~~~~~~~

The figures below were printed by ``throughput`` on seed 132 (``dv/top/run.sh
BUILD ent throughput_2``) over its window of 587 completions, before and after
the early end of two-word cycles. The test plan lists the rate on every seed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Rate (GB/s)
     - 8.676
     - 9.961
   * - Cycles a completion
     - 219.5
     - 191.1
   * - Iterations per OK completion
     - 3.10
     - 3.10
   * - Hard decodes, and failed at the limit
     - 620, 32
     - 620, 31
   * - Decoder cycles spent decoding per completion
     - 637
     - 555
   * - Share of decoder cycles spent decoding
     - 96.8 %
     - 96.8 %
   * - Core idle on the next set's load, on an unload
     - 1.3 %, 1.8 %
     - 1.9 %, 1.2 %
   * - Contexts held, mean
     - 256.0
     - 256.0
   * - Slots held, mean (peak)
     - 249.7 (252)
     - 249.7 (252)
   * - Reads waiting for a slot, mean (peak)
     - 0.0 (1)
     - 0.0 (1)
   * - Reads in the channel, mean (peak)
     - 149.7 (168)
     - 167.6 (180)
   * - Planes waiting for a decoder, mean (peak)
     - 99.0 (115)
     - 80.9 (92)
   * - Payload beats waiting at the AXI master, peak
     - 1
     - 1
   * - Flash data input busy
     - 75.2 %
     - 84.9 %
   * - AXI write data busy
     - 63.8 %
     - 73.3 %

Program path
------------

The program path encodes payloads for the flash program operation. You give
it a program descriptor naming a profile and the source address of a data
part in buffer memory. The encoder reads the data part over the AXI4 read
channels, appends its CRC-32 to form the payload, computes the parity of the
codeword, and sends the codeword to the channel sequencers as a program
request followed by a plane on the program data stream. A program completion
returns for every descriptor. The program path shares the profile table, the
register file, the error log, the clock and the reset with the read path, and
it uses no context, staging slot or tracker entry.

Program descriptor and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``prog_desc_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - Returned in the completion and the program request
   * - ``profile``
     - 4
     - Code profile, which must be valid and encodable
   * - ``src``
     - 64
     - Byte address of the data part in buffer memory, a multiple of 32
   * - ``die``
     - 7
     - Die to program, below ``NUM_DIES``
   * - ``row``
     - 24
     - Row address, passed to the program request
   * - ``cw_index``
     - 2
     - Codeword index within the page, passed to the program request
   * - ``page_type``
     - 2
     - Page type, passed to the program request

.. list-table:: ``prog_cpl_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - The descriptor's tag
   * - ``status``
     - 2
     - ``prog_status_e``: 0 OK, 1 DESC_ERROR, 2 READ_ERROR
   * - ``crc``
     - 32
     - For OK, the CRC-32 placed in the payload. 0 for the other statuses

.. list-table:: ``prog_req_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 16
     - The descriptor's tag
   * - ``die``, ``row``, ``cw_index``, ``page_type``
     - 7, 24, 2, 2
     - As in the descriptor
   * - ``plane_beats``
     - 8
     - Beats of the plane that follows, ceil(N / 256)

A program plane has the format of a hard-read plane (see `Code and data
format`_). Codeword bit i is bit i mod 256 of beat i / 256, the plane is
ceil(N / 256) beats, the bits from N up in the last beat are 0, and
``pd_tlast_o`` is set on the last beat and on no other.

The AXI4 read master drives ``arid_o`` = 0, ``arsize_o`` = 5 (32 bytes),
``arburst_o`` = INCR, ``arcache_o`` = 0011 and ``arprot_o`` = 000. A burst has
1 to 16 beats (``arlen_o`` 0 to 15) and never crosses a 4 KiB boundary. The R
beats must return in request order, as they do for a single ID. ``rid_i`` and
``rlast_i`` are not used, because the encoder counts the beats of each burst.
``rready_o`` is high whenever the block is out of reset, because a burst is
only requested when the encoder has room for all of its beats.

Encodable profiles
~~~~~~~~~~~~~~~~~~

The encoder accepts a profile whose parity part, block columns ``kb`` to
``nb`` - 1, has this structure:

* ``mb`` is at least 3.
* Block column ``kb`` has exactly three circulants: rows 0 and ``mb`` - 1 with
  the same shift a, and one row r with 0 < r < ``mb`` - 1 and shift b.
* Block column ``kb`` + j, for j from 1 to ``mb`` - 1, has exactly two
  circulants, rows j - 1 and j, both of shift 0.

The payload columns may hold any circulants. The profile unit checks the
structure at COMMIT and keeps an encodable bit per profile, which you read in
``PROF_ENCODABLE``. An accepted COMMIT sets the bit when the structure holds
and clears it otherwise. An accepted OPEN clears it, and so does reset. A
refused OPEN or COMMIT changes nothing, and an ABORT leaves the profile not
valid and not encodable. The read path takes any valid profile, encodable or
not.

Encoding
~~~~~~~~

Write u_c for payload block column c (codeword bits c x Z to c x Z + Z - 1,
c < ``kb``), p_j for parity block column ``kb`` + j, and P_s v for the vector
whose bit k is v[(k + s) mod Z]. With this convention a circulant (i, c, s)
adds P_s x_c to check block i, as in `Code and data format`_. For each block
row i let lambda_i be the XOR of P_s u_c over the circulants (i, c, s) with
c < ``kb``. The XOR of all check blocks cancels the dual diagonal and the two
shifts a, so the parity is

* p_0 = P_b^-1 (lambda_0 + ... + lambda_(mb-1)), that is p_0[k] = S[(k - b) mod Z] for the sum S,
* p_1 = lambda_0 + P_a p_0,
* p_(j+1) = p_j + lambda_j + P_b p_0 when j = r, else p_j + lambda_j, for j from 1 to ``mb`` - 2.

The codeword is unique for its payload, so the plane is exact and the
reference model must match it bit for bit.

The payload is K / 8 bytes, in the format of `Code and data format`_. Its
first D = K / 8 - 4 bytes are the data part, read from ``src`` to ``src`` +
D - 1, and its last four bytes are the CRC-32 of the data part, least
significant byte first. The encoder reads ceil(D / 32) beats, and the bytes of
the last beat past the data part are ignored. When the data part ends on a
beat boundary, or the CRC crosses one (D mod 32 = 0 or above 28), the payload's
last beat holds no byte of the data part, and the encoder makes that beat
itself. A profile with K = 32 (Z = 32, ``kb`` = 1) has an empty data part. Its
descriptor issues no read, and its payload is the CRC-32 of no bytes, which is
0.

Program job outcomes
~~~~~~~~~~~~~~~~~~~~

A program descriptor is accepted when ``pdesc_ready_o`` is high, which
``CONTROL.ENABLE`` controls as `Encoder (ks_enc)`_ states. A descriptor is
checked in this order, and the first cause that applies
completes it DESC_ERROR and logs ``ErrDescriptor`` with bit 19 of the info
set:

.. list-table::
   :header-rows: 1

   * - Case
     - Cause
   * - ``die`` >= ``NUM_DIES``
     - 2
   * - ``src`` not a multiple of 32
     - 3
   * - Profile not valid or open for loading
     - 1
   * - Profile valid but not encodable
     - 5

A descriptor with cause 2 or 3 does not acquire its profile. A descriptor that
passes every check holds one use of its profile from its acquire until its
completion is queued, so an OPEN of the profile is refused meanwhile.

An R beat with ``rresp_i`` SLVERR or DECERR (``rresp_i[1]`` set) fails its
codeword. The remaining beats of the codeword are still taken and dropped,
nothing of the codeword is sent, neither request nor beat, and the codeword
completes READ_ERROR once all its beats have arrived. The completion of a
failed codeword logs ``ErrProgRead`` with the tag and the ``rresp_i`` of its
first failing beat. EXOKAY is taken as OKAY.

The completion of a sent codeword is queued when its last plane beat is
accepted. The completion of a DESC_ERROR or READ_ERROR job is queued in its
turn, after the completion of the job before it. The profile use of a job is
released when its completion is queued, and its error log entry is reported
in the same cycle.

Order of the program streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Program completions leave in descriptor order, whatever their status.
* Program requests leave in descriptor order, and planes leave in the order of
  their requests, so the channel sequencer pairs the n-th request with the n-th
  plane. A job that ends DESC_ERROR or READ_ERROR has neither.
* A request leaves only once its codeword is complete in the encoder and every
  R beat of it returned OKAY. The first beat of its plane is never accepted
  before the request, and may be accepted in the same cycle or later.
* Beats of one plane leave in order, and a plane is never interleaved with
  another.

The encoder holds two codewords, so the read and encoding of one codeword
overlap the sending of the one before it. A request can leave while the plane
before it is still being sent.

Throughput
~~~~~~~~~~

The enterprise build encodes a codeword of a Z = 256, ``kb`` = 140, ``mb`` =
12 encodable profile whose payload columns have degree 4 in at most 211
cycles, which is 9 GB/s of payload at 425 MHz. This holds with a read latency
of 200 cycles from the AR handshake to the first R beat, no backpressure on
any stream, and a new descriptor always waiting, on one profile and on two
such profiles in alternation. A payload column of degree d takes ceil(d / 4)
cycles of the encoder's accumulator, and a column with no circulant takes one.

Media health monitor
--------------------

The media health monitor watches the read path and asks you to refresh a
block that is losing margin. It counts the senses of every block, because
each read disturbs the other pages of its block, and it scores the outcome of
every decode, because a block whose reads need recovery is losing charge. When
a count or a score reaches its threshold, the monitor sends a refresh request
on the refresh request stream. It never changes a read, a decode or a
completion, and the read path never waits on the refresh stream. The monitor
is present in both builds (``CAP2.HEALTH``) and is disabled after reset.

To use it, set the thresholds and weights, write ``HEALTH_CTRL`` with
``ENABLE`` set once ``HEALTH_STATUS.SWEEP`` reads 0, take the requests from the
refresh stream, and write ``HEALTH_ERASE`` for every block that you erase. The
rules of this section are exact unless they say that an order is free.

Refresh request
~~~~~~~~~~~~~~~

.. list-table:: ``refresh_req_t``, most significant field first
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``die``
     - 7
     - Die of the block
   * - ``block``
     - 24
     - Block number, right-aligned (row bits 23 to W of its rows)
   * - ``page_type``
     - 2
     - Page type of the event that raised the request
   * - ``reason``
     - 1
     - ``refresh_reason_e``: READ_DISTURB 0, RETENTION 1
   * - ``count``
     - 20
     - The block's stored sense count when the request was queued
   * - ``score``
     - 16
     - Score of the decode event that raised a RETENTION request, else 0

``refresh_valid_o`` is driven from a flop. A request that was kept pending
and is sent later by the walk (see `Requests`_) carries the page type of the
event that raised it, the stored count when it is queued, and a score of 0,
because the table does not keep scores.

Blocks, keys and sets
~~~~~~~~~~~~~~~~~~~~~

The block of a row is row bits 23 to W, right-aligned. The monitor keeps its
own copy of W. After reset the copy is 10, the reset value of
``TRACKER_SPLIT.WL_BITS``, and a clear (``HEALTH_CTRL.CLEAR``) loads it from
``WL_BITS`` as that register stands in the cycle of the clear. A write of
``TRACKER_SPLIT`` changes the copy only at the next clear, so you should clear
the monitor after you change ``WL_BITS``.

The key of a block is K = {die, block}, 31 bits, with die in bits 30 to 24.
The health table has ``HEALTH_SETS`` sets of four ways: 1,024 sets in the
enterprise build and 256 in the client build. With S = log2(``HEALTH_SETS``),
the set of a key is the XOR of the S-bit parts of K from bit 0 upward, the last
part zero-extended:

.. list-table::
   :header-rows: 1

   * - Build
     - Set
   * - Enterprise (S = 10)
     - K[9:0] XOR K[19:10] XOR K[29:20] XOR K[30]
   * - Client (S = 8)
     - K[7:0] XOR K[15:8] XOR K[23:16] XOR K[30:24]

An entry holds a valid bit, the key, a 20-bit sense count that saturates at
0xFFFFF, a requested bit and, for a request kept pending, its reason and page
type. Each set also holds a floor, the largest count evicted from the set
since the last clear or reset. Reset and a clear leave every entry invalid and
every floor 0.

Events
~~~~~~

Three kinds of event reach the table.

.. list-table::
   :header-rows: 1

   * - Event
     - Made for
     - Carries
   * - Sense
     - Every flash read request at its handshake on the flash request port: host, recovery and stripe-member reads alike
     - die, row, page type, strobe count (1, 3 or 7)
   * - Decode
     - Every completion with status OK, UNCORRECTABLE or WRITE_ERROR, at its handshake on the completion port, whatever its step. Every stripe member that finishes OK or UNCORRECTABLE after decode results of its own and had not been told to stop when its finish was formed
     - die, row, page type, and the status, step, iterations, corrected bits and offsets of the completion or member finish
   * - Erase
     - Every accepted write of ``HEALTH_ERASE``
     - die, block

A completion with status ERASED, FLASH_ERROR or DESC_ERROR makes no event. A
member that ends FLASH_ERROR, and a member that stripe rebuild told to stop
before its finish was formed, make none either, whatever they decoded before.

Each kind of source has a small FIFO in the monitor. A sense event enters its
FIFO in the cycle of its flash request handshake, a completion's decode event
enters the decode FIFO in the cycle of its completion handshake, and an erase
event enters in the cycle before ``pready_o`` is high for its write. A member
decode event enters a FIFO of its own when recovery hands the member's finish
to stripe rebuild, which is not seen at the ports.

The sources offer a transfer only while the monitor's FIFO has room, which
the monitor tells them from a flop. So ``freq_valid_o`` and ``cpl_valid_o``
can be held low for a few cycles while the two sources both send events
every cycle, but never while the table keeps up, and no ready output of the
block depends on the monitor or on the refresh stream.

The arbiter takes at most one event a cycle, one cycle or more after it
entered its FIFO. An erase event is taken first. Otherwise the arbiter takes a
sense event or a decode event, and when both wait it takes the kind that it
did not take last (after reset, sense first). A decode event of a completion
goes ahead of a member's. An event waiting alone in the first cycle it can be
taken is taken in that cycle, so a sense event of a flash request handshake in
cycle t is taken in cycle t + 1 unless an erase or an alternation holds it.

Events take effect in the order they are taken, each seeing every earlier
one whole, whatever their sets. The whole effect of an event includes whether
its request was queued or kept pending, which is decided in cycle c + 8 for an
event taken in cycle c (see `Requests`_), so a model at the ports can apply
each event in that cycle. A sense or decode event taken while
``HEALTH_CTRL.ENABLE`` is clear, in the cycle of a clear pulse or while
``HEALTH_STATUS.SWEEP`` is set is dropped. An erase event is dropped only in
the cycle of a clear pulse or while the sweep runs, because the sweep removes
every entry anyway. It is applied whether the monitor is enabled or not.

Score
~~~~~

A decode event's score is

   score = min(0xFFFF, W_step[step] + ((corrected x W_corr) >> 6) + ((iterations x W_iter) >> 4) + W_neg x M + U)

with the weights of `Health registers`_, where M is the largest magnitude of
the event's negative offsets (0 when no offset is negative, 128 for -128) and
U is W_unc when the status is UNCORRECTABLE, else 0. Every shift truncates,
and the sum is formed without overflow before it saturates.

Table
~~~~~

An event looks up its key in its set. A sense or decode event that misses
allocates a way: the lowest-numbered invalid way, else the valid way with the
lowest count among those with no request pending (the lowest-numbered among
equals), else, when all four ways have a request pending, the way with the
lowest count (the lowest-numbered among equals). An evicted valid entry raises
the set's floor to its count when that is higher, and when it had a request
pending, that request is lost and counted in ``STAT_REFRESH_LOST``. The new
entry takes the key, the requested bit clear and, as its count, the set's
floor after the eviction.

A sense event then adds its strobe count to the entry's count, saturating. A
decode event leaves the count as it is. An erase event that finds its key
invalidates the entry, which drops its count, its requested bit and any
pending request, and leaves the floor as it is. An erase event that misses
does nothing.

A block outside the table has had no more senses than its set's floor since
its erase notification, the last clear or reset, because its count was at
most the floor when it was evicted and any later sense would have allocated
it. A stored count is therefore an upper bound of its block's senses, and a
READ_DISTURB request can come early but never late. A set's floor rises only
when a fifth block with more senses than the floor is read in the set.
``HEALTH_STATUS.FLOOR`` shows the largest floor of all sets since the last
clear or reset, so you can see when a clear is due.

Requests
~~~~~~~~

After a sense event, an entry whose count is at least ``HEALTH_RD_THRESH``
and whose requested bit is clear raises a READ_DISTURB request with its count,
the event's page type and a score of 0. After a decode event, an entry whose
requested bit is clear raises a RETENTION request when the event's score is
at least ``HEALTH_RET_THRESH``, with the entry's count, the event's page type
and the score. Raising sets the requested bit, so an entry raises at most one
request until it is erased, evicted or cleared.

A raised request is queued in the refresh queue of 16 requests. The request of
an event taken in cycle c is queued in cycle c + 8 when fewer than 16 requests
are held at the start of that cycle, counting each from the cycle after it was
queued to the cycle of its handshake on the refresh port, and it is offered on
``refresh_valid_o`` from cycle c + 9 at the earliest. Requests leave the queue
in the order they were queued. When the queue is full the request is kept in
its entry as pending. While any request is pending, a walk of the sets in the
cycles in which no event reaches the table queues pending requests while the
queue has room. The walk queues each pending request exactly once, in an
order that is free, with the entry's count when it is queued and a score of
0. An entry stays in its set while its request is pending, unless all four
ways of the set are pending and a miss must evict one, as described above.

A clear drops every pending request and counts each in
``STAT_REFRESH_LOST``. Requests already queued are sent. So every raised
request leaves exactly once on the refresh stream, is counted lost, or is
dropped by an erase of its block.

A sense or decode event taken while the monitor is enabled and no request is
pending is therefore predicted exactly at the ports from the handshakes of the
flash request, completion and refresh ports and the ``HEALTH_ERASE`` writes.
Only a member's decode event and the order of the walk are not seen there.

Clear and reset
~~~~~~~~~~~~~~~

A ``HEALTH_CTRL`` write with ``CLEAR`` set pulses the clear in the cycle in which
``pready_o`` is high for the write, unless a sweep is running, in which case
the clear is ignored. ``HEALTH_STATUS.SWEEP`` reads 1 from the next cycle for
exactly ``HEALTH_SETS`` + 8 cycles. Events taken before the pulse take effect
before the clear, and the requests they raise are queued as usual. Then the
sweep writes every set invalid with its floor at 0, one set a cycle, and sets
the largest floor to 0.

The table is also swept after reset. The monitor leaves reset with the block,
two cycles after ``rst_ni`` rises, and ``HEALTH_STATUS.SWEEP`` reads 1 until
``HEALTH_SETS`` + 8 cycles after that. ``refresh_valid_o`` is low during reset.
Events of the first cycles after reset are dropped by the sweep and by
``ENABLE``, which is clear after reset.

Erase notification and the tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``HEALTH_ERASE`` write is also queued for the threshold tracker, whose
entries of the erased block hold the offsets of its old data. The tracker's
erase queue holds eight notifications. A write while it is full waits with
``pready_o`` low until it has room. The tracker serves the queue by a walk of
its 1,024 sets in cycles in which it takes no lookup or update, and
invalidates every entry whose key has the erased die and block, whatever its
wordline group and page type (see `Threshold tracker (ks_tracker)`_).
``HEALTH_STATUS.WALK`` reads 1 while an erase is queued or a walk runs. An
erase written while the tracker's own sweep runs (after reset, or after a
``TRACKER_CTRL`` write with ``CLEAR`` set) is discarded by the tracker, whose
sweep leaves no entry of the block anyway, and ``WALK`` stays 0 for it. A
lookup taken after it reads 0 finds no entry of an erased block that an
update taken before then wrote, so you should wait for ``WALK`` to read 0
before you read the block's new data, if you want its first read to use the
descriptor's offsets.

Health registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0D0
     - ``HEALTH_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``; 1 ``CLEAR``, write 1 to clear the table, reads 0. A write with ``CLEAR`` set also writes ``ENABLE``
   * - 0x0D4
     - ``HEALTH_STATUS``
     - RO
     - 0x00000001
     - 0 ``SWEEP``, a clear or the sweep after reset is running; 1 ``WALK``, the tracker has an erase queued or walking; 27:8 ``FLOOR``, the largest set floor
   * - 0x0D8
     - ``HEALTH_RD_THRESH``
     - RW
     - 0x000186A0
     - 19:0 read-disturb threshold in senses (100,000)
   * - 0x0DC
     - ``HEALTH_RET_THRESH``
     - RW
     - 0x00000200
     - 15:0 retention threshold in score units (512)
   * - 0x0E0
     - ``HEALTH_STEP_W0``
     - RW
     - 0x30201000
     - W_step of steps 0 to 3, step k in bits 8k + 7 to 8k
   * - 0x0E4
     - ``HEALTH_STEP_W1``
     - RW
     - 0xFFC08060
     - W_step of steps 4 to 7, step k in bits 8(k - 4) + 7 to 8(k - 4)
   * - 0x0E8
     - ``HEALTH_TERM_W``
     - RW
     - 0xFF040810
     - 7:0 W_corr, 15:8 W_iter, 23:16 W_neg, 31:24 W_unc
   * - 0x0EC
     - ``HEALTH_ERASE``
     - WO
     -
     - 6:0 die, 31:8 block. A write makes an erase event. A die of ``NUM_DIES`` or more is refused with PSLVERR and ``ErrApbValue``. Reads return 0

Writes of the thresholds and weights may come at any time, and each event
uses the values that stand when it is taken. ``HEALTH_STATUS`` reads the
status as it stands when the read is decoded. A ``HEALTH_ERASE`` write takes
exactly two wait states when the tracker's erase queue has room.

Where health events meet
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - An erase and a sense or decode event of the same block waiting for the arbiter in one cycle
     - The erase is taken first, so the block counts again from its set's floor
   * - An erase while the sweep runs
     - Dropped by the monitor, and still queued for the tracker
   * - An erase while the monitor is disabled
     - Applied as when enabled
   * - A clear during traffic
     - Events taken before the pulse take effect and their requests are queued. Events taken from the pulse until the sweep ends are dropped. Pending requests are counted lost, queued ones are sent
   * - A ``TRACKER_SPLIT`` write in mid-traffic
     - The monitor keeps its copy of W until the next clear. The tracker uses the new split at once
   * - A lookup of an erased block's key during the tracker's walk
     - Hit or miss, by whether the walk has passed its set: the order is free
   * - A lookup of an erased block's key after ``HEALTH_STATUS.WALK`` reads 0
     - Miss, unless an update of that key was taken after the walk ended
   * - An update of an erased block's key while the walk that serves the erase runs
     - Dropped
   * - A ``HEALTH_ERASE`` write while the tracker's erase queue is full
     - ``pready_o`` stays low until the queue has room
   * - Two requests raised in one cycle
     - Cannot happen: the table takes one event a cycle
   * - A raised request and the walk in one cycle
     - The raised request is queued first; the walk uses only cycles in which no event reaches the table

LLR adaptation
--------------

The LLR adaptation unit (``ks_adapt``) tunes the LLR table to the media while
the block runs. It counts, for every soft-decoded host frame that converged and
whose payload was written with a matching CRC, how many payload bits of each
soft index were decoded as 0 and as 1. It keeps those counts per channel key,
and once a key has gathered enough bits it computes new channel values and
writes them into the LLR sets of the profiles that you select. It never changes
a decode in flight, and an adapted entry applies, like an ``LLR_DATA`` write,
from the next frame that fetches its set. The unit is present in both builds
(``CAP2.ADAPT``) and is disabled after reset.

To use it, give each profile a media group in ``ADAPT_GROUPS``, set the bits of
the profiles to adapt in ``ADAPT_MASK``, choose the window, minimum count and
gain, and write ``ADAPT_CTRL`` with ``ENABLE`` set once ``ADAPT_STATUS.SWEEP``
reads 0. Before you load a profile's LLR set yourself, clear its mask bit, so
that no later update overwrites your values. The rules of this section are
exact unless they say that an order is free.

Channel keys
~~~~~~~~~~~~

A key is 7 bits, {group, page type, bucket, seven}, with the media group in
bits 6:5, the page type in bits 4:3, the retention bucket in bits 2:1 and bit 0
set for seven strobes. There are 128 keys. The group of a frame is the
``ADAPT_GROUPS`` field of its profile, so profiles used on different media
never pool their counts. The code profile itself is not part of the key. An
update of a key is written to LLR table key {profile, page type, bucket,
seven} of each profile of the key's group.

Counted frames
~~~~~~~~~~~~~~

A soft frame is counted when, at its dispatch to the soft decoder, all of
these hold: its context is a host context (below ``HOST_CTX``),
``ADAPT_CTRL.ENABLE`` is set, the ``ADAPT_MASK`` bit of its profile is set,
``ADAPT_STATUS.SWEEP`` is clear and no clear pulse comes in that cycle. Its
key is formed then, from the group of its profile as it stands in that cycle. Stripe members' frames are never counted,
because their payloads go to stripe rebuild, and a rebuilt payload is not
decoded. Later writes of the mask or the groups do not change a frame already
dispatched.

A frame is identified by its context. The soft decoder holds one frame at a
time, and the recovery sequencer dispatches the next decode of a context only
after it has taken the verdict of the context's last payload, so no context has
two frames between dispatch and verdict. The read sequence number is therefore
not needed, and the post-decode check does not carry it.

As a counted frame loads, every staging row that the soft decoder reads is kept
in the index buffer, so that soft index i of codeword bit n is the value of its
two (S = 3) or three (S = 7) bit-planes, with bit 2 of the index 0 for S = 3.
When the frame converges, its payload is counted as it leaves the soft
decoder. For payload beat b and bit j, with 256b + j < K, the bit has soft index
i of codeword bit 256b + j, and it adds one to the frame's h_i, and also to its
n1_i when the decoded bit is 1. K is 8 times the beat's ``bytes`` field, so the
padding bits of the last beat are never counted. A frame holds 16 counts
of 16 bits.

A counted frame takes one of four queue entries at its first payload beat and
keeps it until its own verdict. The soft decoder starts the payload of a
counted frame only while an entry is free, so a counted frame is never
skipped. A frame that is not counted never waits. This cannot deadlock,
because a verdict needs only the AXI write path.

Verdicts
~~~~~~~~

Every converged host frame gets exactly one verdict from the post-decode check,
after the last write response of its payload. A verdict passes when the CRC
matched and every write response was OKAY. Verdicts are paired with queue
entries by context, never by order. A verdict whose context has no entry is
ignored: those of hard-decoded payloads, member payloads, rebuilt payloads and
frames that were not counted, or were dropped before their first payload beat.

A passed verdict of an entry that was not dropped adds the frame's counts to
its key's bins. Frames are added one at a time, in the order of their
verdicts. Any other verdict frees its entry.

A counted frame is dropped, and counted once in ``STAT_ADAPT_DROPPED``, in the
first of these cases that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - Dropped in the cycle of
   * - The soft decoder reports the frame not converged
     - Its result handshake
   * - A clear, or a disable, while the frame has not been added
     - The clear pulse, or the cycle in which ``ENABLE`` falls
   * - Its verdict fails (CRC mismatch or a write response error)
     - The match of its verdict, three cycles after the verdict (see `Adaptation timing`_)

A dropped frame that holds an entry keeps it, marked dropped, until its own
verdict is matched, so a later frame is never paired with an earlier frame's
verdict. A frame whose passed verdict has been matched is freed at the clear
or disable, and one whose verdict is still on its way to the match is freed
at the match. A frame dropped before its first payload beat takes no entry
and no longer waits for one.

Bins
~~~~

Each key holds, for each soft index i (0 to 7), h_i, the counted bits of index
i, and n1_i, those decoded as 1. Both are 24 bits and saturate at 0xFFFFFF. For
three strobes only indices 0 to 3 ever count. An add saturates each count
separately. Reset and a clear set every count of every key to 0.

Update rule
~~~~~~~~~~~

After a frame is added, the unit forms the key's total T, the sum of its eight
h_i, and when T is at least 2^W (W = ``ADAPT_WINDOW`` as it stands in that
cycle) the key is updated. The rule below is exact, and every quantity is an
integer.

* lg(x) = 16e + f for x >= 1, where e is the position of the leading one of x
  and f is the four bits below it, bits e - 1 to e - 4, with bits below bit 0
  taken as 0 when e < 4. lg(1) = 0, lg(2) = 16, lg(3) = 24 and
  lg(2^24) = 384.
* n0_i = h_i - n1_i. N0 is the sum of n0_i and N1 the sum of n1_i over the
  key's eight indices, formed without overflow (27 bits).
* d_i = lg(n0_i + 1) - lg(n1_i + 1) - lg(N0 + 1) + lg(N1 + 1). Because
  n0_i <= N0 and n1_i <= N1, -431 <= d_i <= 431, which fits 10 bits.
* p_i = d_i x G with G = ``ADAPT_GAIN`` (8 bits, unsigned, four fractional
  bits), at most 109,905 in magnitude (18 bits signed).
* r_i = (p_i + 128) >>> 8, an arithmetic shift, so r_i is p_i / 256 rounded
  to the nearest integer with halves rounded up (-384 gives -1, -385 gives -2,
  128 gives 1).
* v_i = min(15, max(-15, r_i)).

A positive channel value favours 0, so an index seen mostly with decoded zeros
gets a positive value. The class totals N0 and N1 remove the data's own balance
of ones and zeros. The clip is symmetric, so a saturated value never favours a
one, and it never reaches +16, which a 5-bit entry cannot hold. The class
totals assume payloads that hold both values, as scrambled data does. A key
fed only with payloads of one value has no counts of the other class, and
then every index leans to that other class. For example, with all payload
bits decoded as 0, h_i = 1,000 and T = 4,096 give d_i = -33 and, at gain 1.0,
a value of -2, which favours a one.

Index i is written when h_i is at least ``ADAPT_MIN``, and otherwise keeps its
table value. Indices 4 to 7 of a three-strobe key are never written. The
update writes v_i to the written indices of the set of every profile whose
``ADAPT_GROUPS`` field equals the key's group, in ascending profile order, and
the profile unit drops the write of a profile whose ``ADAPT_MASK`` bit is clear
in the cycle in which it takes that write. No set write taken after the
write that cleared a profile's bit has completed writes that profile, and an
``LLR_DATA`` write of its entries made after that completion reaches the table
after any earlier set write, so your value stands.

Then the key's counts decay. With ``ADAPT_CTRL.DECAY`` clear each h_i and n1_i
is halved (shifted right by one, so n1_i <= h_i still holds), and with
``DECAY`` set all of them are cleared. ``GROUPS``, ``MIN`` and ``GAIN`` are
taken when the update starts, ``DECAY`` when the counts decay, and the mask at
each set write. The unit serves one key at a time, and a frame whose verdict
comes during an update waits in its queue entry.

An update starts only when ``ENABLE`` is set in the cycle of its comparison and
no clear is pending or sweeping. Every update is counted in
``STAT_ADAPT_UPDATES``, also when no profile is in its group, and its key is
shown in ``ADAPT_STATUS.LAST_KEY``.

Adaptation registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x180
     - ``ADAPT_CTRL``
     - RW
     - 0
     - 0 ``ENABLE``; 1 ``CLEAR``, write 1 to clear every bin, reads 0; 2 ``DECAY``, 0 halve the counts of an updated key, 1 clear them. A write with ``CLEAR`` set also writes ``ENABLE`` and ``DECAY``
   * - 0x184
     - ``ADAPT_STATUS``
     - RO
     - 0x00000001
     - 0 ``SWEEP``, a clear is pending or the bins are being swept; 1 ``UPDATE``, an update is running; 10:8 ``QUEUE``, queue entries held (0 to 4); 22:16 ``LAST_KEY``, key of the last update since reset
   * - 0x188
     - ``ADAPT_MASK``
     - RW
     - 0
     - 15:0 profile p's frames are counted and its sets written while bit p is set
   * - 0x18C
     - ``ADAPT_GROUPS``
     - RW
     - 0
     - Media group of profile p in bits 2p + 1 to 2p
   * - 0x190
     - ``ADAPT_WINDOW``
     - RW
     - 0x00000010
     - 4:0 W, an update is due when a key holds at least 2^W counted bits, 12 to 22. Other values are refused with PSLVERR and ``ErrApbValue``
   * - 0x194
     - ``ADAPT_MIN``
     - RW
     - 0x00000100
     - 19:0 minimum count: an index with fewer counted bits keeps its table value
   * - 0x198
     - ``ADAPT_GAIN``
     - RW
     - 0x00000020
     - 7:0 gain G, unsigned with four fractional bits (0x10 is 1.0)
   * - 0x1A0
     - ``ADAPT_BIN_ADDR``
     - RW
     - 0
     - 10:0 bin address {key, soft index, count}: 10:4 key, 3:1 soft index, 0 count (0 h_i, 1 n1_i)
   * - 0x1A4
     - ``ADAPT_BIN_DATA``
     - RO
     - 0
     - 23:0 the count at ``ADAPT_BIN_ADDR``. A read advances ``ADAPT_BIN_ADDR`` by one, wrapping from 2,047 to 0

Sixteen reads of ``ADAPT_BIN_DATA`` from address 16k return key k's h_0,
n1_0, h_1, n1_1 and so on to n1_7. A read returns the count as it stands after
every add, decay and sweep write that the unit made before it served the read,
and it is served only while the bins are free of them (see `Adaptation
timing`_). Writes of the other registers may come at any time, and each value
is used as the rules above state. ``ADAPT_STATUS`` reads the status as it stands
when the read is decoded.

Adaptation timing
~~~~~~~~~~~~~~~~~

Inside the block the frame's verdict is the handshake between the post-decode
check and the recovery sequencer, in cycle v. The unit matches it with the
frame's queue entry in v + 3. When the bins are free in that cycle, that is no
add, update, sweep or bin read holds them and no earlier frame waits, the
frame's add follows this timeline, which the reference model may use exactly.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - v + 3
     - The verdict is matched and the key's line is read
   * - v + 5
     - The bin write: the line with the frame added is written, and the frame is counted in ``STAT_ADAPT_FRAMES``
   * - v + 6
     - T is compared with 2^W. When an update is due it starts in this cycle: ``GROUPS``, ``MIN`` and ``GAIN`` are taken, and ``UPDATE`` and ``LAST_KEY`` read the update from v + 7. Otherwise the bins are free from v + 7
   * - v + 19
     - The set write of the first profile of the group is offered to the profile unit
   * - v + 19 + 4k
     - Uncontended, the profile unit takes set write k (k = 0 for the first profile of the group) in this cycle, writes its entries in cycle v + 22 + 4k, and a set read whose handshake comes in v + 23 + 4k or later returns the new set
   * - One cycle after the last set write is taken
     - The decay write of the key's line; at v + 19 when the group has no profile. ``UPDATE`` reads 0 from this cycle, and the bins are free from the next cycle

A bin read that is waiting is served before an add that could start in the
same cycle, which can delay the add by one cycle. At the profile unit a set
write waits for an ``LLR_DATA`` access that reached the table before it or in
the same cycle, and for a set read, so set write k is taken in v + 19 + 4k to
v + 20 + 8k, and its entries are written within seven cycles after it is
taken. An update whose group holds all 16 profiles has thus written its last
set by v + 147 when the bins were free at v + 3. A frame whose verdict comes
while the bins are busy waits for the work ahead of it: at most an update in
progress and three earlier frames, each of which can start an update.

At the ports, the verdict of a frame T comes after the write response
handshake that completes T's payload (in cycle b_T) and before the completion
handshake of T's job (in cycle c_T). So every set write of an update that T's
add starts is written into the table after b_T and no later than c_T + 800. A
soft frame F of the same (profile, page type, bucket, seven) fetches its set
after the handshake of its soft read request (r_F) and before the first AXI W
beat of its payload, or before its job's completion handshake when no payload
beat of the job follows (e_F). When [r_F, e_F] and [b_T, c_T + 800] overlap, F
may have decoded with either set, and the reference model must accept the
outcome of either. Directed tests that need one exact result keep their soft
frames out of that window, for example by reading ``ADAPT_STATUS`` until
``UPDATE`` and ``QUEUE`` read 0 before the next soft read.

Clear, disable and reset
~~~~~~~~~~~~~~~~~~~~~~~~

An ``ADAPT_CTRL`` write with ``CLEAR`` set pulses the clear in the cycle in
which ``pready_o`` is high for the write, unless ``SWEEP`` is set, in which
case the clear is ignored. ``SWEEP`` reads 1 from the next cycle. In the cycle
of the pulse every frame that has not been added is dropped (see `Verdicts`_),
and an add already past its line read completes its bin write but starts no
update. An update in progress finishes its set writes and its decay write.
Then the sweep writes lines 0 to 127 with zeros, one line a cycle, from the
first cycle after the pulse in which the bins are free (the cycle after the
pulse when they are free in it), and ``SWEEP`` reads 0 from the cycle after
line 127 is written. Frames
dispatched while ``SWEEP`` is set are not counted.

A disable is the cycle in which ``ADAPT_CTRL.ENABLE`` falls, the cycle in which
``pready_o`` is high for the write that clears it. It drops the frames that
have not been added, as a clear does, and keeps the bins. An add already past
its line read completes, and an update in progress finishes, but no update
starts while ``ENABLE`` is clear.

The unit leaves reset with the block, two cycles after ``rst_ni`` rises, and
sweeps its bins at once, line k in the k-th cycle after it leaves reset
(counting from 0), so ``ADAPT_STATUS`` reads 0x00000001 until ``SWEEP`` falls
128 cycles after the unit leaves reset. A reset in mid-update leaves nothing
of it, because it also clears the LLR table and every queue entry. The
adaptation settings are in the register file and take their reset values, and
a register access in the first cycle after reset is answered with its usual
wait states, except that an ``ADAPT_BIN_DATA`` read waits with ``pready_o`` low
until the sweep has ended.

Where adaptation requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - An ``LLR_DATA`` write and a set write of the same entry
     - Applied in the order they reach the LLR table, the register write first in the same cycle. A register access reaches the table two cycles after the first cycle of its APB access phase (``psel_i`` and ``penable_i`` high), and a set write when the profile unit takes it. Uncontended, an ``LLR_DATA`` write whose ``pready_o`` is high in cycle p is written in cycle p - 3
   * - An ``LLR_DATA`` read of an entry that a set write is writing
     - Returns the value before or after the set write, by the order above
   * - A set read and a set write of the same set
     - The set read returns the whole old set or the whole new set, never a mix: the new one when its handshake comes after the set write's entries are written
   * - A clear of a mask bit and an update that reaches that profile
     - The write is dropped when the bit is clear in the cycle the profile unit takes it
   * - A soft frame of a key whose update is running
     - Decodes with the old or the new set, see `Adaptation timing`_: the order is free in the window
   * - Two verdicts of queued frames while an update runs
     - Both wait in their entries and are added in verdict order after the update
   * - A verdict in cycle v and a clear in v to v + 3
     - The clear is applied before the match in v + 3, so the frame is dropped and counted once, and the match frees its entry
   * - A verdict whose context has no entry
     - Ignored
   * - A lowered ``ADAPT_WINDOW`` while a key holds more than the new 2^W bits
     - The key is updated after its next add, because the window is compared at each add
   * - An ``ADAPT_BIN_DATA`` read during an update or a sweep
     - Waits with ``pready_o`` low until the bins are free, then returns the counts after the update or sweep
   * - A write of ``CLEAR`` while ``SWEEP`` is set
     - The clear is ignored; the written ``ENABLE`` and ``DECAY`` apply

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Descriptor acquire and OPEN of the same profile
     - One arbiter; acquire first in the same cycle (see `Use counts and the open of a profile in use`_)
   * - Two slot requests of one class
     - Granted in arrival order. A request that cannot be granted waits, and no later request of its class is granted before it
   * - Slot requests of different classes
     - Order free between classes
   * - Slot release and slot request in one cycle
     - The release is applied first, so the request can use the released slot
   * - Release of a context whose slot request waits, and slot frees in one cycle
     - The release withdraws the request before the freed slots are granted, so they go to the next request that waits
   * - Two events of one context
     - Processed in arrival order at the recovery sequencer. A context has at most one read and one decode outstanding
   * - Staging reads of several decoders and the flash input's reads and writes on one bank
     - The flash input is served first, and the decoders share what is left round-robin per bank. A decoder request that loses stays in its port's buffer and its data comes later
   * - Column map fetches of several decoders and the encoder
     - Round-robin, one fetch at a time
   * - Program acquire and read acquire in one cycle
     - Both are served in that cycle, and each raises the use count of its profile
   * - Program acquire and OPEN of the same profile
     - The same arbiter as for a read acquire; the acquire first in the same cycle, so the program job is accepted and the open is refused as busy
   * - Program path and read path on AXI
     - Independent: the read channels carry only program reads and the write channels only read-path payloads
   * - Program completion, request and plane of one job
     - The request is accepted no later than the plane's first beat, and the completion is queued after the plane's last beat
   * - Payloads of several decoders to the AXI master
     - Round-robin per payload; a payload is never interleaved with another
   * - Completions from finished jobs and rejected descriptors
     - Round-robin between the two sources
   * - ``LLR_DATA`` accesses, adapted set writes and the soft decoder's set reads at the LLR table
     - See `Where adaptation requests meet`_

Units
-----

Each unit connects to its neighbours with valid-ready streams whose outputs are
registered. The port lists of the units are in their RTL. This section states
what each stream carries and promises.

Intake (``ks_intake``)
~~~~~~~~~~~~~~~~~~~~~~

The intake owns the host context free list (``HOST_CTX`` contexts, numbered from
0) and the member context free list (``MEMBER_CTX`` contexts, numbered from
``HOST_CTX``). It holds for each context the descriptor's tag, destination and
profile. It validates each descriptor, acquires the profile through the profile
unit, takes a context and sends a ``job_t`` to the recovery sequencer. A
rejected descriptor becomes a ``desc_reject_t`` to the post-decode check and an
error log entry. ``desc_ready_o`` is low while no host context is free. It
is a flop that follows ``CONTROL.ENABLE`` one cycle late, as ``pdesc_ready_o``
does. After a ``CONTROL`` write that clears ``ENABLE`` it is low from the
cycle after the one in which ``pready_o`` is high for the write, and in that
cycle it is as it would be without the write. After a write that sets
``ENABLE`` it stays low up to and including the write's ``pready_o`` cycle. A
``ctx_release_t`` from the recovery sequencer returns a
context to its free list and releases its profile use. The post-decode check
reads a context's tag and destination through a lookup port with one cycle of
latency.

Stripe rebuild asks for member jobs with a ``member_req_t`` on ``mreq``. The
intake takes a request only while a member context is free, and it takes that
context at once, so the stripe unit can never hold more member jobs than there
are member contexts. The request then waits in a holding register until it
enters the same queue as the descriptors. While a request is held,
``desc_ready_o`` is low, so a member job waits at most one descriptor. The
member job acquires its profile through the same acquire port in queue order.
The stripe job holds a use of that profile, so the acquire succeeds. The intake
sends the member job to the recovery sequencer as a ``job_t`` with the member
context, the member's die, ``stripe_width`` 0 and the member number in
``member_index``. In the first cycle that it offers the job, it pulses
``mgnt`` with the member number and the context. ``mgnt`` has no ready.
Member requests do not depend on ``CONTROL.ENABLE``, because they serve jobs
that were already accepted. A member context is released through the
``ctx_release_t`` port like a host context, and its profile use is released
with it.

Profile and LLR tables (``ks_profile``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The profile unit holds the geometry, the circulant list in load order, a column
map, a valid bit, a use count and a load generation for each profile, and the
LLR table. It performs the register accesses of the profile window and the LLR
table forwarded by the register file. The acquire port answers each request with
``acquire_rsp_t`` (valid profile, its generation and geometry) a fixed number of
cycles later, in order, and raises the use count on success. The release port
lowers it.

A decoder fetches a column map with a request naming the profile. The answer is
``nb`` ``colmap_beat_t`` beats, one per block column in column order, the last
flagged. Each beat carries the geometry and the generation of the profile, and
the column's circulants in block-row order. Entries of a column past its degree
are zero. When an OPEN is accepted, the profile unit pulses an invalidate
naming the profile, and every decoder drops its column-map copies of that
profile. A copy is then never taken for a later load of the profile, even when
the 8-bit load generation has wrapped to the copy's value. The hard decoders
and the soft decoder share this one invalidate.

The soft decoder fetches a circulant list with a request naming the profile.
The profile unit serves one list fetch at a time, so ``list_req_ready_o`` is
low from the request handshake until the cycle after the handshake of the last
beat. The answer is one ``circ_beat_t`` per circulant in load order. Each beat
carries the profile, its geometry and its generation as they stood at the
request handshake. ``row_last`` is set on the last circulant of each block row
and ``last`` on the final circulant. A fetch of a profile that is not valid is
answered with a single beat whose row, column and shift are 0 and whose
``row_last`` and ``last`` are set. The decoder must hold a use of the profile
for the whole fetch, because the list of a profile that is reopened during a
fetch is not defined.

The first beat is offered three cycles after the request handshake at the
earliest, and later beats follow one a cycle while ``list_ready_i`` is high.
Fetches and the load share the list memory, and the load is served first. Each
accepted ``PROF_ENTRY`` write takes the memory for up to two cycles, during
which a running fetch waits. The column-map fetches of the hard decoders are
served independently of the list fetch.

The LLR port answers each ``llr_key_t`` request with the ``llr_set_t`` of that
key (profile, page type, bucket and strobe count). Element i of the set is the
entry at soft index i, so it is LLR table index {key, i}. The answer comes
exactly two cycles after the request handshake, on ``llr_rsp_valid_o``, and
requests are answered in order. There is no ready on the answer.
``llr_req_ready_o`` is driven from a flop. It is low while the LLR table is
cleared after reset (up to 520 cycles), and low for one cycle after each set
read that finds an ``LLR_DATA`` access waiting for the table, so that a
register access is never held off for more than a cycle at a time.
A set read returns the value of an ``LLR_DATA`` write when its handshake comes
no earlier than the cycle before the profile unit answers that write on its
register port (``reg_rsp_valid_o``), and the old value when it comes earlier.
A set read requested after ``pready_o`` of the write therefore sees the new
value.

The set write port takes whole LLR sets from the adaptation unit. An
``llr_write_t`` names the LLR key (profile, page type, bucket, strobe count),
carries eight values and an entry mask, and writes the values whose mask bit is
set. ``llr_wr_ready_o`` is driven from a flop. It is low while the table is
cleared after reset, and otherwise high while no set write is held. A write
taken in cycle w while bit ``profile`` of ``llr_wr_allow_i`` is clear is
dropped, and it still holds the port as a write would. The unit asserts that
every value under a set mask bit is within -15 to +15.

One port of the table serves set reads, register accesses and set writes.
A set read takes the port in the cycle of its handshake, ahead of everything
else, so its answer keeps its fixed latency. An ``LLR_DATA`` access and a set
write each read the word, merge the new value in and write it back, and they
never interleave: the one that reached the table first is served first, the
register access first when both arrive in the same cycle. A register access
arrives in the cycle it is forwarded, and a set write in the cycle of its
handshake. Without other traffic a set write taken in cycle w reads the word in
w + 1 and writes it in w + 3, ``llr_wr_ready_o`` is high again from w + 4, and
a set read whose handshake comes in w + 4 or later returns the new set. A set
read never returns part of a write, because each write is one word.
``llr_req_ready_o`` is also low for one cycle after each set read that finds a
set write waiting for the port, so that a set write never waits for more than
one set read and one register access before its word is written. Its entries
are written within seven cycles of its handshake while set reads come no more
often than the soft decoder makes them (one a frame), and within ten when set
reads come back to back.

Staging (``ks_staging``)
~~~~~~~~~~~~~~~~~~~~~~~~

Staging holds ``NUM_SLOTS`` plane slots of up to 152 rows of 256 bits in eight
single-port banks. Row r of the slot that holds bit-plane b of a read lies in
bank (r + b) mod 8, at bank address slot x 19 + r / 8. A hard read uses one slot
as bit-plane 0. A soft read of S strobes uses two slots (S = 3) or three
(S = 7), and slot b holds bit-plane b of its soft index.

Slots are reserved by a ``slot_req_t`` from the recovery sequencer, a whole read
at once, in one of three classes. A hard read asks for one slot with
``strobes`` = 1. A soft read asks for ``slots`` = 2 with ``strobes`` = 3, or
``slots`` = 3 with ``strobes`` = 7, in the recovery or member class. Normal
reads use only unreserved slots. Recovery and member reads may use their own
reserve (``SLOT_RESERVE``) and then unreserved slots. A request that cannot be
granted waits in its class's queue, and a request for several slots waits until
all of them fit. Classes are served round-robin among the heads that fit, so a
soft read is certain to be granted under steady first-read traffic only when
its class's reserve is at least three slots. Staging answers each request with
an ``StgGrant`` event carrying the request's sequence number and the slots in
bit-plane order in ``slot[0]`` to ``slot[2]`` (unused entries are don't care).
From the grant on, staging takes beats for the context's read with that
sequence number, writes them at the context's write
pointer through the soft-bit assembler and counts the zeros of plane 0 over its
first ``cw_bits`` bits. When the read ends and all its beats are written, it
sends ``StgReadDone`` with the status (OK, wrong length, flash error) and that
zero count.

A slot is owned from its grant until a decoder frees it after loading it, or
until the recovery sequencer releases the context's slots. A release frees
every slot of the context's last grant that a decoder has not freed. A release
of a context whose read has not ended abandons the read: its slots are freed,
its later beats are dropped, and ``StgDrained`` is sent when the read ends.
A release of a context whose slot request still waits withdraws the request,
and no grant or event follows for it. The recovery sequencer never makes such
a release, because it releases slots only after a grant.

Staging has ``NUM_READERS`` = ``NUM_HARD_DEC`` + 1 read ports. Port i serves
hard decoder i, and port ``NUM_HARD_DEC`` serves the soft decoder. A decoder
reads a slot row with a ``stg_read_t`` request naming the slot, the row
(``beat``) and the bit-plane that the slot holds (``plane``, 0 for a hard read
and b for slot b of a soft read). ``rd_req_ready_o`` is driven from a flop. The
data of each accepted request returns on ``rd_data_valid_o`` and ``rd_data_o``
in request order, at least ``StgReadLatency`` (4) cycles after the request
handshake. The latency varies with the traffic on the banks, and the decoder
must take the data in any cycle. Each port buffers up to four requests, so it
sustains one request a cycle while its rows meet no other access on their
banks.

Every granted read is answered by exactly one ``StgReadDone`` or ``StgDrained``.
When a release meets the last beat of the read in the same cycle, the beat is
taken first, and ``StgReadDone`` is sent.

Recovery sequencer (``ks_recovery``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The recovery sequencer keeps the state of every context and runs the rule of
`Recovery escalation`_ for host and member contexts alike. It processes every
event through one pipeline at one event per cycle. An event of a context is
processed after the earlier events of the same context, whose state is
forwarded to it. It requests slots, issues flash reads from per-die queues,
dispatches frames to the hard decoders and the soft decoder, asks staging to
release slots on paths that end a read without a decoder load, sends a
``finish_t`` for every job and releases contexts to the intake. Every output
that an event can produce is queued in a queue that cannot overflow, so no
event waits inside the pipeline.

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Source
   * - New job
     - Intake, a ``job_t`` (host or member context)
   * - Tracker answer
     - Threshold tracker, a ``trk_answer_t`` for each lookup
   * - Slot grant, read done, drained
     - Staging
   * - Read issued
     - The read issuer, one cycle after the flash request handshake
   * - Hard and soft decode results
     - Hard decoders (``hard_result_t``), soft decoder (``soft_result_t``)
   * - Verdict
     - Post-decode check, after the last write response of a payload
   * - Rebuild outcome
     - Stripe rebuild, a ``stripe_result_t`` for each job handed to it
   * - Member stop
     - Stripe rebuild, the context of a member to stop
   * - Read timeout
     - The timeout sweep
   * - Finish taken, place handed over
     - Internal

Decode results and rebuild outcomes are taken ahead of verdicts, so the result
of a frame is always processed before the verdict of its payload.

The sequencer looks the job's key up in the tracker before it requests the
first slot. It makes the second lookup of the history step after the first
decode failure, also when the read budget has run out, so every job whose first
decode failed counts two lookups in the statistics. A stripe member stopped
before its first decode result makes no second lookup, because it finishes
at that result. A recovery read of a host context reserves
its slots in the recovery class, and every read of a member context in the
member class. A soft read reserves its two (S = 3) or three (S = 7) slots in
one request, and the strobe count and spacing in force at that decision are
kept with the read. A slot request and its read carry the context's sequence
number plus one (modulo 16), and the context takes that number when the read is
issued. A request whose grant ends the job without a read therefore leaves the
number unchanged. Only the first read is checked for an erased page. The
zero count of every hard read is kept to score it by ones balance, and the
zero count of a soft read is not used. The tracker update of a successful job
leaves on ``trk_up`` before the job's finish leaves the sequencer.

A host context takes a place of its die when its first decode fails. When
``RECOVERY_PER_DIE`` places of the die are taken, or earlier contexts of the
die are already waiting, the context joins the die's wait list. A context gives
up its place when its job finishes or when it is handed to stripe rebuild. The
place then goes to the oldest waiter of the die, unless the die holds more
places than ``RECOVERY_PER_DIE`` (after the register was lowered), in which case
it is dropped. A waiter is therefore admitted only when a place is given up,
also after the register was raised. A flash error or timeout on the first read
takes no place.

When the escalation of a host job that names a stripe ends, the sequencer
hands the job to stripe rebuild (``rb``) and waits for its outcome
(``stres``). A failed rebuild finishes the job UNCORRECTABLE at once. After a
successful one, the rebuilt payload goes through the post-decode check, and its
verdict, under the job's own context, finishes the job. A member context
(number ``HOST_CTX`` or above) sends its finish to stripe rebuild on ``mfin``
instead of the completion queue, and it is released to the intake once stripe
rebuild has taken the finish. A member told to stop (``mabort``) finishes at
its next decision point (tracker answer, slot grant, read end, decode result or
verdict) without another read or decode: FLASH_ERROR when the read ends with a
flash error or a wrong length or times out, ERASED when its first read is
erased, and UNCORRECTABLE otherwise. A read whose grant is processed before the
stop is still issued, and the context is held until it has ended. A stop for a
member that has already finished is ignored.

For each decode result processed, the sequencer reports on ``stat_o`` whether
it came from a hard or the soft decoder, with its iterations and corrected
bits, and it reports each read timeout that fired.

The sequencer marks each member finish that makes a health decode event
(``mfin_health_o``, beside ``mfin``): a member that finishes OK or
UNCORRECTABLE from a decode result of its own and had not been told to stop
when its finish was formed. A stop that arrives after that is ignored, as
above, so the member still makes its event. The top pushes the event into the
monitor in the cycle of the ``mfin`` handshake, and it offers a marked finish
to stripe rebuild only while the monitor's member FIFO has room. In the same
way the top pushes a sense event at every flash request handshake and offers
a request on ``freq_valid_o`` only while the sense FIFO has room. Every
``finish_t`` carries the job's die, row and page type.

Hard decoder (``ks_hard_dec``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hard decoder takes a ``hard_disp_t`` naming the context, the slot, the profile
and its load generation. It fetches the column map when its copy for the frame
set differs in profile or generation, or was dropped by an invalidate, loads the plane from the slot, frees the
slot, decodes, reports a ``hard_result_t`` and, when the frame converged,
streams the payload as ``payload_beat_t`` beats. The handshake of a frame's
result always completes before the first beat of its payload is offered.

The decoding rule below is exact. Let y be the channel word (the plane) and x
the current word, with x = y at the start. Let d(c) be the degree of block
column c (its number of circulants), and T(d) the threshold for degree d from
``HARD_THRESH0`` and ``HARD_THRESH1``, taken when the frame starts. A relaxation
count R starts at 0 for each frame.

1. Compute S = H x. If S is zero, the frame converges with 0 iterations.
2. For iteration t = 1, 2 and so on, decide every bit from the x and S at the
   start of the iteration. For bit n = c x Z + j, let u(n) be the number of
   circulants (r, c, s) of column c for which S[r x Z + ((j - s) mod Z)] is 1,
   and let E(n) = u(n) + (x[n] XOR y[n]). Bit n flips when d(c) > 0 and
   E(n) >= max(T(d(c)) - R, 1).
3. Apply every flip of the iteration to x at once and recompute S = H x.
4. If no bit flipped in iteration t, R becomes min(R + 1, 15).
5. If S is zero, the frame converges with t iterations. Otherwise, if t equals
   the iteration limit, the frame fails with t iterations. Otherwise the next
   iteration starts.

An iteration limit of 0 reports a frame with a nonzero initial syndrome as
failed with 0 iterations.

A frame whose flips in iteration t are exactly those of iteration t - 1, with
at least one flip, can never converge. Its x returns to the word it held two
iterations earlier, R stays the same, and the two words alternate up to the
limit. The decoder ends such a frame as soon as t has the parity of the limit,
so it holds the word that the limit would leave, and reports it failed with the
limit as ``iterations``. The result is the one that the rule gives, and only
the decode time is shorter.

.. list-table:: ``hard_result_t``
   :header-rows: 1

   * - Field
     - Value
   * - ``converged``
     - 1 when the final S is zero
   * - ``iterations``
     - t at the end
   * - ``corrected``
     - Number of bits n < N where the final x differs from y, whether or not the frame converged
   * - ``initial_weight``
     - Weight of H y
   * - ``final_weight``
     - Weight of the final S, which is 0 when converged

The payload is bits 0 to K - 1 of the final x, sent as ceil(K / 256) beats of
``payload_beat_t`` with ``bytes`` = K / 8 on every beat and ``last`` on the
final beat.

Post-decode check (``ks_postdec``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The post-decode check takes whole payloads from the decoders, one payload at a
time, computes the CRC over the payload and checks it against the payload's own
CRC field while the AXI master writes the payload. After the payload's last
write response it sends a ``verdict_t`` to the recovery sequencer. It turns
each ``finish_t`` into a completion, reading the context's tag through the
intake's lookup port before it accepts the ``finish_t``, and turns each
``desc_reject_t`` into a DESC_ERROR completion.

The payload sources are numbered in this order: the hard decoders 0 to
``NUM_HARD_DEC`` - 1, the soft decoder ``NUM_HARD_DEC`` and stripe rebuild
``NUM_HARD_DEC`` + 1. A payload of a member context (``ctx`` >= ``HOST_CTX``)
is not written to buffer memory. Its beats leave unchanged on ``mpay`` in
order, and its CRC outcome leaves on ``mcrc`` as a ``member_crc_t`` once the
last beat has been computed. Its ``verdict_t`` has ``write_ok`` = 1 and is sent
only after the ``mcrc`` handshake, so the stripe unit always has a member's
payload and CRC outcome before the recovery sequencer can finish that member.
Member payloads take their turn in the same round-robin as written ones, and a
stalled ``mpay`` holds the payload path. Verdicts of written and member
payloads alternate when both wait. Every other payload, the rebuilt one from
stripe rebuild included, is written and checked as above.

The completion queue keeps the die, row and page type of each ``finish_t``
with its completion and shows them beside ``cpl_o`` (``cpl_die_o``,
``cpl_row_o``, ``cpl_page_type_o``). In the cycle of every completion handshake
whose status is OK, UNCORRECTABLE or WRITE_ERROR the top pushes a
``health_decode_t`` into the monitor, and it offers such a completion on the
completion port only while the monitor's decode FIFO has room.

Register file (``ks_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file is the APB4 slave. It holds the settings, shows the status
(``status_t``), forwards the profile and LLR accesses to the profile unit,
keeps the error log and the statistics, and drives ``irq_o``. The settings
leave on these ports, each driven from flops:

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Registers
   * - ``cfg_o``
     - ``cfg_t``
     - ``CONTROL``, ``HARD_*``, ``ERASED_THRESH``, ``READ_TIMEOUT``, ``SLOT_RESERVE``
   * - ``soft_cfg_o``
     - ``soft_cfg_t``
     - ``SOFT_CTRL``
   * - ``rec_cfg_o``
     - ``rec_cfg_t``
     - ``READ_BUDGET``, ``RETRY_COUNT``, ``VALLEY_CTRL``, ``VALLEY_RANGE``, ``RECOVERY_PER_DIE``, ``SOFT_READ``, ``RETRY_TABLE`` (entry e of page type p in ``retry[p][e]``)
   * - ``trk_cfg_o``
     - ``trk_cfg_t``
     - ``TRACKER_CTRL.ENABLE``, ``TRACKER_SPLIT``
   * - ``trk_clear_o``
     - pulse
     - High for one cycle, the cycle in which ``pready_o`` is high, for each ``TRACKER_CTRL`` write with ``CLEAR`` set
   * - ``health_cfg_o``
     - ``health_cfg_t``
     - ``HEALTH_CTRL.ENABLE``, ``HEALTH_RD_THRESH``, ``HEALTH_RET_THRESH``, ``HEALTH_STEP_W0``, ``HEALTH_STEP_W1``, ``HEALTH_TERM_W``
   * - ``health_clear_o``
     - pulse
     - As ``trk_clear_o``, for each ``HEALTH_CTRL`` write with ``CLEAR`` set, and low while ``HEALTH_STATUS.SWEEP`` is set in that cycle
   * - ``erase_valid_o``, ``erase_ready_i``, ``erase_o``
     - ``health_erase_t``
     - One transfer per accepted ``HEALTH_ERASE`` write, held until the tracker and the monitor both take it. ``pready_o`` is high in the cycle after the transfer
   * - ``adapt_cfg_o``
     - ``adapt_cfg_t``
     - ``ADAPT_CTRL.ENABLE`` and ``DECAY``, ``ADAPT_MASK``, ``ADAPT_GROUPS``, ``ADAPT_WINDOW``, ``ADAPT_MIN``, ``ADAPT_GAIN``
   * - ``adapt_clear_o``
     - pulse
     - As ``trk_clear_o``, for each ``ADAPT_CTRL`` write with ``CLEAR`` set, and low while ``adapt_status_i.sweep_busy`` is set in that cycle
   * - ``adapt_req_valid_o``, ``adapt_req_o``
     - ``reg_req_t``
     - ``ADAPT_BIN_ADDR`` and ``ADAPT_BIN_DATA`` accesses, forwarded to the adaptation unit as the profile window is forwarded to the profile unit, a one-cycle pulse in the cycle after the access is decoded. ``pready_o`` is high in the cycle after ``adapt_rsp_valid_i``

``ADAPT_STATUS`` reads ``adapt_status_i``, and ``stat_i.adapt`` adds its
``added`` and ``update`` bits and its ``dropped`` count to the three adaptation
counters.

A new setting appears on its port in the cycle in which ``pready_o`` is high
for the write. ``TRACKER_STATUS.BUSY`` reads ``trk_busy_i`` as it stands when
the read is decoded.

The register file registers ``stat_i`` once before counting, so the events
presented in cycle c reach the counters at the end of cycle c + 1. Each cycle
carries at most one event of each kind, and at most one of ``hard_dec`` and
``soft_dec``, whose ``iterations`` and ``corrected`` fields are added to that
decoder's sums. The ``STAT_CLEAR`` write is applied at the end of the cycle
before ``pready_o`` is high, so the events presented up to two cycles before
the cycle in which ``pready_o`` is high are cleared, and the events of the
cycle before it and later are counted.

Soft-bit assembler (``ks_softbit``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A soft read of S strobes is stored as a soft index per bit, the number of
strobes that read one, in two bit-planes (S = 3) or three (S = 7). Bit-plane b
of the index is held in the read's slot b. The assembler sits in the staging
input and takes every beat of a live read in arrival order. A beat of plane 0
(and every beat of a hard read) writes its row directly, with the strobe bit
as the index. A beat of a later plane reads every bit-plane of its row, adds
the strobe bit and writes the result back three or four cycles after its reads,
so a beat reads up to three banks and writes them back later. Within one long
plane a beat's reads and the write-back of the beat three or four ahead of it
never share a bank, so a long plane of one read sustains one beat a cycle.

Reads of different contexts interleave beat by beat and a plane may be only one
to three beats long, so a beat's reads can meet a pending write-back. Beats
wait in a queue of eight, and the assembler compares the beat at its head with
the write-backs in flight. A write-back normally lands three cycles after the
beat's reads. When the beat at the head needs a bank of that write-back, the
reads go first and the write-back is held for one cycle in a buffer of one
beat. A held write-back always lands in the next cycle, beside the next
write-back when their banks differ, and otherwise that write-back is held in
turn. The banks take two write-backs a cycle for this. The beat at the head
waits a cycle when its reads need a bank of the held write-back. When a read is
of the same slot and row as a pending write-back, held ones included, the beat
waits until the write-back has landed, so no strobe count is lost. Beats behind
a waiting beat wait too, and ``fd_tready_o`` falls while the queue holds more
than four beats. The input also waits while the read-end queue lacks room for
the beats in flight.

A beat leaves the assembler for the zero count and the read end three cycles
after its reads, whether or not its write-back is held. The read-end event
reaches ``evt_o`` no sooner than five cycles after the beat leaves, and a held
write-back lands one cycle after it, so a decoder never reads a slot before the
last write-back of its read has landed.

The strobe count S is stored with the read at its slot request and used for the
assembly and, through the dispatch, for the LLR lookup, so later register
writes do not change a read in flight. A wrong-length plane or an error beat in
any plane ends the read as an error once all its planes, or the error beat,
have arrived, with the same outcomes as a hard read. Beats past a plane's
length are dropped, and the rows that a short plane did not reach keep the
count of the earlier planes. The content of the slots of a read that ended in
error is undefined. The zero count of a soft read is not used.

The hard-read bit of a soft index i is 1 when i > S / 2 (integer division),
which is the value that the middle strobe read.

Soft decoder (``ks_soft_dec``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The soft decoder takes a ``soft_disp_t`` naming the context, the read's two or
three slots, the strobe count, the profile with its load generation, the page
type and the retention bucket. It fetches the circulant list of the profile
when its copy differs in profile or generation, or was dropped by an
invalidate. It fetches the ``llr_set_t`` of (profile, page type, bucket,
``seven``), with ``seven`` set when S = 7, once per frame, when the frame
starts loading, so an LLR write applies from the next frame. It loads the
planes, frees each slot once loaded, decodes, reports a ``soft_result_t`` and,
when the frame converged, streams the payload as ``payload_beat_t`` beats in
the hard decoders' format. The handshake of a frame's result always completes
before the first beat of its payload is offered. Settings (``SOFT_CTRL``) are
taken when a frame starts.

The payload credit ``pay_credit_i`` comes from a flop of the adaptation unit,
which keeps it high while the decoder's frame is not counted. After the result
handshake of a converged frame, the decoder starts the payload in the first
cycle, from the handshake cycle on, in which ``pay_credit_i`` is high, and it
does not look at the credit again until the next frame's result. The credit
therefore delays only the first beat of a payload and never holds a payload
mid-frame, which the decoder asserts. With the credit held high the decoder
behaves as without it.

The decoding rule below is exact. All values are two's complement integers.

* Channel value L(n) of bit n is entry i(n) of the LLR set, where i(n) is the
  bit's soft index. A positive value favours 0. ``sat(v, M)`` clips v to
  [-M, M].
* The APP A(n) is 10 bits, kept in [-511, 511]. A check message R is 6 bits,
  kept in [-31, 31]. At the frame start A(n) = 4 x L(n) and every message is
  0. The factor of four gives the messages a step of a quarter of the
  channel value's step.
* The hard decision of bit n is 1 when A(n) < 0.
* An iteration processes the block rows in order 0 to ``mb`` - 1. A block row
  is processed as one layer: all its Z check rows use the APP as it stands at
  the start of the block row. For check row k of block row r, its edges are the
  circulants (r, c, s) of the row in processing order (see below), edge e
  touching bit n(e) = c x Z + ((k + s) mod Z).
* Phase one, for every edge: Q(e) = sat(A(n(e)) - R_old(e), 511) and its
  magnitude M(e) = min(``|Q(e)|``, 63). m1 is the smallest M(e), e1 the first
  edge in processing order with M(e) = m1, and m2 the smallest M(e) over the
  other edges (63 when the row has one edge). When several edges share m1,
  m2 = m1, so the order of the edges changes no value. The sign product P is
  the XOR of the signs of every Q(e) (sign 1 when Q(e) < 0).
* Normalization with the factor N of ``SOFT_CTRL`` (N / 16):
  ``norm(m) = min(31, (m x N + 8) >> 4)``.
* Phase two, for every edge: the magnitude is norm(m2) for e1 and norm(m1) for
  the other edges, negative when P XOR sign(Q(e)) is 1, giving R_new(e). Then
  A(n(e)) = sat(Q(e) + R_new(e), 511) and R_new(e) is kept as R_old(e) of the
  next iteration.
* The old message of an edge is rebuilt from the row's stored m1 and m2 after
  normalization, the index of e1, P and the edge's stored sign of Q, so the
  storage holds exactly the values above.

The saturation at 511 never acts. A channel value is at most 16 in magnitude
and a bit has at most 12 check messages, so ``|A(n)|`` is at most
4 x 16 + 12 x 31 = 436 and ``|Q(e)|`` at most 436 + 31 = 467.

Stopping is exact. For every check row the decoder takes the parity of the
hard decisions of its bits as phase one reads them. An iteration is clean when
every such parity is even and no hard decision changes at any phase-two write
of the iteration, so the hard decisions at its end satisfy every check.

1. With an iteration limit of 0 no iteration runs: the syndrome of the channel
   decisions (sign of L) is computed, and the frame converges with 0
   iterations when it is zero and fails otherwise.
2. Otherwise iterations t = 1, 2 and so on run. After a clean iteration t the
   frame converges with t iterations.
3. When iteration t equals the limit and was not clean, the syndrome of the
   final hard decisions is computed. The frame converges with t iterations when
   it is zero and fails otherwise.

.. list-table:: ``soft_result_t``
   :header-rows: 1

   * - Field
     - Value
   * - ``converged``
     - 1 when the final hard decisions satisfy every check
   * - ``iterations``
     - t at the end
   * - ``corrected``
     - Number of bits n < N whose final hard decision differs from the
       hard-read bit of its soft index
   * - ``final_weight``
     - Syndrome weight of the final hard decisions, 0 when converged

The payload is bits 0 to K - 1 of the final hard decisions.

With P lanes (``SOFT_LANES``), Z = m x Q where m is the smallest divisor of Z
for which Q <= P. A block row is processed as m sub-layers of Q check rows that
share no bits, which gives the same result as the rule above. Every Z that is
a multiple of 16 from 32 to ``MAX_Z`` and every profile that fits the build's
limits decodes, a fully dense 12 x 152 profile included.

The profile unit answers a circulant list fetch with one ``circ_beat_t`` per
circulant in load order, ``row_last`` on the last circulant of each block row
and ``last`` on the final one, each carrying the profile's geometry and
generation. It answers an LLR set request with the eight entries of the key a
fixed number of cycles later, in order. For S = 3, entries 4 to 7 are not used.

The decoder holds one frame at a time. ``disp_ready_o`` rises again only after
the previous frame has ended, with its result handshake when it failed or its
last payload beat when it converged, and after every slot of that frame has
been freed. The LLR request is raised in the cycle after the dispatch
handshake, and the circulant list request, when the copy misses, one cycle
later. The LLR response is taken in whichever cycle it arrives. An invalidate
of the profile whose list is being fetched does not stop the fetch: the frame
decodes with that list, and the copy is dropped when it is complete.

The rows of the read are requested in beat order, and within a beat in plane
order, plane b from ``slot[b]``. At most eight requests are outstanding. Slot b
is freed once the data of the last row of plane b has returned, so the frees of
a frame leave in plane order. The frame is written into the APP memory at one
word of Q values a cycle, so a Z = 256 frame in the enterprise build takes one
staging row a cycle. The payload leaves at two words a cycle, one beat a cycle
when Q is 128.

An iteration issues one APP word read a cycle, one per circulant and sub-layer,
and stalls a read whose word still waits for its write-back. To move the reads
of words that the block rows before still write back toward the end of a row,
the decoder processes the circulants of each block row in an order of its own,
which depends only on the circulants of the code and not on the load order.
With p the block row processed before row r and q the one before p, row r
takes first the circulants whose column is not in row p, then those in p but
not in q, then those in both, each group in ascending column order. For rows
2 and up, p = r - 1 and q = r - 2. Row 1 has p = 0 and no q, so its second
group holds every column that it shares with row 0. Row 0 has p = ``mb`` - 1
and q = ``mb`` - 2, which is row 0 itself when ``mb`` = 2. A profile of one
block row is processed in ascending column order.

The decoder puts the list in this order while it copies it. It lowers
``list_ready_o`` at the start of a block row while both of its row buffers are
taken, and it writes row 0 last, after the last row has arrived. The copy is
complete, and the frame starts to load, about as many cycles after the last
beat as rows ``mb`` - 1 and 0 hold circulants together (104 cycles for
``ent_z256`` with the beats offered back to back).

The table gives the pipeline figures in cycles.

.. list-table:: Soft decoder pipeline
   :header-rows: 1

   * - Step
     - Cycles
   * - Last read of a sub-layer to its minima being ready for phase two
     - 5
   * - Start of phase two of a sub-layer to the write-back of its edge i
     - 4 + i
   * - Last read of a sub-layer to the earliest read of a word that its edge i
       writes, which may be in the cycle of the write-back
     - 9 + i
   * - Iteration of a Z = 256 profile of 580 circulants in any load order,
       enterprise build, no backpressure
     - at most 1,300: 1,160 reads plus stall and overhead cycles (1,223.1 for
       ``ent_z256`` and 1,243.7 for the random code ``soft_random_z256`` in
       ``make soft-speed``)

Phase one of the next iteration starts before the verdict of the current one
is known. When the iteration is clean, its result is offered a few cycles after
its last write-back, and the work already started is discarded behind it. When
the iteration limit is reached, the syndrome pass runs directly behind the last
iteration. It reads two sub-layers of a block row at a time, so with m = 2 it
takes half the reads of an iteration.

Threshold tracker (``ks_tracker``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker caches the last good offsets of 4,096 keys in 1,024 sets of four
ways. A key is (die, block, wordline group, page type). With W =
``TRACKER_SPLIT.WL_BITS`` and G = ``TRACKER_SPLIT.GROUP_SHIFT``, the wordline
is row bits W - 1 to 0, the block is row bits 23 to W, and the wordline group
is the wordline shifted right by G. Block and wordline group together are
therefore row bits 23 to G, and W does not change which rows share a key. The
rule below is exact.

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
   * - Key K (33 bits)
     - ``{die, page_type, row >> G}``: die in bits 32 to 26, page type in bits 25 and 24, the shifted row in bits 23 to 0
   * - Set (10 bits)
     - K[9:0] XOR K[19:10] XOR K[29:20] XOR K[32:30], the last part zero-extended

A lookup that finds its key answers hit with the stored offsets and raises the
entry to most recently used. A lookup that does not answers miss with all
offsets zero and changes nothing. An update writes the offsets into the key's
entry and raises it to most recently used. When the key is not present, the
update allocates the lowest-numbered invalid way of the set, or the least
recently used way when all four are valid, so its entry is evicted.

The tracker takes at most one transfer per cycle, from either port.
``lk_ready_o`` and ``up_ready_o`` are registered and never high together. The
port that is ready in a cycle is granted in the cycle before, from the valids
offered then. A port that will still be offering is granted when the other is
not, and when both will be, they alternate. When neither will be, the grant
stays with the port that holds it. A stream of transfers on one port is
therefore taken every cycle, and a port that starts to offer while the other
holds the grant waits one cycle.

Transfers take effect exactly in the order they are taken, so a lookup taken
after an update of the same key sees it, back to back on the same set
included. Answers leave in lookup order, and ``hit_o`` or ``miss_o`` is high
for one cycle in the cycle after each answer transfer. The answer to a lookup
taken in cycle t is offered on ``ans_valid_o`` in cycle t + 3, or later while
an earlier answer is still held. At most four answers
are held, counting those still in the pipeline, and ``lk_ready_o`` stays low
while a further lookup could overflow them. The grant then goes to the update
port, so updates are still taken while the answer port stalls.

A transfer taken while ``cfg_i.enable`` (``TRACKER_CTRL.ENABLE``) is clear, in
the cycle of a ``clear_i`` pulse, or while ``busy_o`` is set is dropped. A
dropped lookup answers miss with all offsets zero, and a dropped update has no
effect. Transfers taken before the cycle of a ``clear_i`` pulse take effect
before the clear.

A ``clear_i`` pulse while ``busy_o`` is clear starts a sweep that invalidates
every entry. ``busy_o`` (``TRACKER_STATUS.BUSY``) is set from the next cycle for
exactly 1,024 cycles. A pulse while ``busy_o`` is set is ignored. The table
is also swept after reset, so ``busy_o`` is set during reset and for 1,025
cycles after ``rst_ni`` rises, and no entry written before a reset survives it.
``lk_ready_o`` and ``up_ready_o`` are low during reset and in the first cycle
after it.

An entry keeps the key it was written with. If you change ``GROUP_SHIFT`` while
entries are valid, a lookup compares the key it forms under the new split, so
you should clear the tracker after changing ``TRACKER_SPLIT``.

Erase walk. The tracker takes erase notifications (``health_erase_t``) into a
queue of eight places. A notification keeps its place until the walk that
serves it ends, so the eight count the notifications being walked.
``erase_ready_o`` is a flop, low during reset and in the first cycle after it,
and low while all eight places are taken. A notification is matched
with W and G as ``TRACKER_SPLIT`` holds them when it is taken into the queue:
a way matches when K[32:26] equals its die and K[23:0] >> (W - G) equals its
block, so every wordline group and page type of the block matches.

A walk starts when the queue holds a notification and no walk or sweep runs,
and it serves every notification queued at that moment. It visits the sets in
order from 0 to 1,023, one set in each cycle in which no lookup or update is
taken, and writes each set back with every matching way invalid and the ages
unchanged. The walk can visit set 0 in the cycle it starts, and it ends two
cycles after its visit of set 1,023. With the ports idle, ``walk_busy_o`` is
high for 1,026 cycles for a single notification. While a walk runs, an update whose key matches a notification that
it serves is dropped. A lookup taken while it runs may hit or miss a key of a
served block, by whether the walk has passed its set. A lookup taken after the
walk has written its last set never sees such a key unless an update of it
was taken after that. ``walk_busy_o`` is high while the queue holds a
notification or a walk runs. The walk runs whether ``TRACKER_CTRL.ENABLE`` is
set or not. A clear pulse ends a running walk and empties the queue, because
the sweep invalidates every entry, and a notification taken in the cycle of
the pulse or while the sweep runs is discarded. ``walk_busy_o`` is a flop. It
rises in the cycle after a notification is taken and falls in the cycle after
the walk ends or a clear pulse.

Recovery escalation
~~~~~~~~~~~~~~~~~~~

The recovery sequencer escalates a job whose read fails. The rule below is
exact and the reference model follows it. A job has a read budget B
(``READ_BUDGET``, taken when the job starts) and counts its own reads n. A
read is one request whatever its strobe count. A hard read is decoded by a hard
decoder, and it succeeds when the decode converges and the CRC of its payload
matches. The score of a decoded hard read is its initial syndrome weight
(``VALLEY_CTRL.SCORE`` = 0) or its ones balance ``|N - 2 x zeros|``, where zeros
counts the zeros among the N codeword bits of the plane (score 1). Lower is
better. The best point is the offsets of the read with the lowest score so far,
the earliest on a tie.

0. **First read** at the tracker's offsets on a hit, else at the descriptor's.
   An erased plane ends the job as ERASED. A success ends it OK.
1. **History.** The key is looked up again. On a hit whose offsets differ from
   the first read's, and with n < B, one read is made at those offsets.
2. **Retry.** For entry e = 0 to ``RETRY_COUNT`` - 1 of the page type's table:
   the step ends when B - n <= ``ValleyMin`` + 1 (``ValleyMin`` = 4). An entry
   equal to the first read's offsets or to the history read's is skipped.
   Otherwise one read is made at the entry.
3. **Valley.** Let d = ``VALLEY_CTRL.STEP`` and let P + k denote P with k added
   to each of its four offsets. A point is in range when each of its offsets is
   within [``OFFSET_MIN``, ``OFFSET_MAX``]. A read is allowed while B - n > 1
   and fewer than ``VALLEY_MAX`` valley reads were made. From the best point P
   with score s, P - d is read when it is in range and a read is allowed, then
   P + d likewise. If neither read scores below s, the step ends. Otherwise the
   direction is the one of the lower score (minus on a tie), P becomes that
   point, and the walk goes on: P + d or P - d in that direction is read when
   it is in range and a read is allowed, and P moves there when its score is
   below the score at P, else the step ends. A probe of P - d or P + d that is
   out of range is skipped. During the walk, the step ends at a point out of
   range or when no read is allowed.
4. **Soft read.** With n < B, one read with S = ``SOFT_READ.STROBES`` strobes
   and ``SOFT_READ.SPACING`` spacing, centered on the best point. Its slots
   are reserved together in the recovery class.
5. **Soft decode.** The soft read is decoded by the soft decoder. It succeeds
   when the frame converges and the CRC matches.
6. **Stripe rebuild** when the descriptor names a stripe, else the job ends
   UNCORRECTABLE.

A success at any step ends the job OK with that step. A step with nothing to
do is skipped. When the budget runs out, the job goes to step 6. The
completion's ``offsets`` are those of the read that was decoded last (the
center of a soft read), and ``reads`` is n. A read that ends with a flash error
or a timeout ends the job as FLASH_ERROR with the step of that read, unless the
descriptor names a stripe, in which case it goes to step 6.

After a success at steps 1 to 5, the tracker entry of the job's key is written
with the offsets of the successful read.

Per-die fairness: a host context enters recovery when its first decode fails.
At most ``RECOVERY_PER_DIE`` host contexts of one die are in recovery at once,
and a context that fails while its die is full waits, in the order of its
failure, until a place of its die frees. A context leaves recovery when its job
ends or when it reaches stripe rebuild. Member contexts run the same steps
except rebuild, outside the per-die count.

Stripe rebuild (``ks_stripe``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stripe rebuild serves one stripe job at a time, and later stripe jobs wait in
the order they reach it. For a job with stripe width W and member index j,
every member k other than j is read on die ``stripe_first_die`` + k with the
job's row, codeword index, page type, profile, retention bucket and offsets.
Each member takes a member context from the intake, which acquires the
profile for it and sends it to the recovery sequencer as a job of its own. A
member runs the escalation steps 0 to 5. Its payload is not written to buffer
memory: the post-decode check passes it to the stripe unit with its CRC
outcome, and only a payload whose CRC matched enters the accumulator.

The data parts (payload less the CRC field) of all W members XOR to zero, and
every member carries its own valid CRC. The rebuilt data part is the XOR of
the W - 1 members' data parts, and its CRC field is the XOR of their CRC fields,
XORed with the CRC-32 of an all-zero data part when W is odd. The stripe unit
checks the rebuilt CRC before it sends the payload, which is then written
through the post-decode check like a decoded one, and the job completes OK
with step ``stripe``. A rebuilt payload that fails its check ends the job
UNCORRECTABLE (``ErrRebuildCrc``).

When a second member fails (the job's own codeword being the first), the job
ends UNCORRECTABLE at once (``ErrStripeMembers``). The members still running
are told to stop: each ends at its next decision point without a further read,
its outstanding read drains, and its context and profile use are held until
then. Their results are discarded.

The stripe unit connects to its neighbours with these streams.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Carries
   * - ``rb``
     - recovery, stripe
     - ``job_t`` of a host job that reached stripe rebuild
   * - ``mreq``, ``mgnt``
     - stripe, intake, and back
     - ``member_req_t`` of one member, and the ``member_gnt_t`` that names its context
   * - ``mpay``, ``mcrc``
     - post-decode check, stripe
     - Member payload beats, then the ``member_crc_t`` of that payload
   * - ``mfin``
     - recovery, stripe
     - ``finish_t`` of a member context in place of a completion
   * - ``mabort``
     - stripe, recovery
     - Context of a member to stop
   * - ``stres``
     - stripe, recovery
     - ``stripe_result_t``: one per stripe job, ``ok`` or not
   * - ``pay``
     - stripe, post-decode check
     - The rebuilt payload, after an ``ok`` outcome

Normal operation
^^^^^^^^^^^^^^^^

Stripe jobs wait in a queue of ``HOST_CTX`` entries, which cannot overflow
because each holds a host context. The unit takes the oldest job, sizes its
payload from the profile geometry (K / 8 bytes, ceil(K / 256) beats) and
requests members k = 0 to W - 1 in ascending order, skipping j. A request is
offered on ``mreq`` as soon as the previous one was taken, and several may
wait for their ``mgnt`` at once. With fewer member contexts than members, the
intake holds the next request until a member context is released, so members
run in turns.

Member payloads are taken one at a time. After the last beat of a payload,
``mpay_ready_o`` stays low until that payload's ``mcrc`` has been taken. A
payload counts when its context is a running member of the current job, the
job has not failed, the member has not counted before and its CRC outcome
matched. A payload whose CRC outcome failed leaves no trace, and the member may
deliver another payload later. A payload of any other context is taken and
dropped. The accumulator is two buffers of ceil(151 x ``MAX_Z`` / 256) beats:
each beat of a payload is added to the committed sum and written to the other
buffer, and a matching CRC outcome makes that buffer the committed one. Bytes
past K / 8 in the last beat of a member payload are added too and never sent.

A member finish with status OK counts the member, whose payload has then
counted. When all W - 1 members have finished OK, the unit adds the CRC-32 of
K / 8 - 4 zero bytes to the CRC field when W is odd, and checks the rebuilt
payload with its own CRC field. That constant is computed once per job while
the members run. When the check passes, ``stres`` carries ``ok`` = 1 and the
rebuilt payload follows on ``pay`` under the job's context, with ``bytes`` =
K / 8 on every beat, ``last`` on the final beat and zero bytes past K / 8.
``rebuild_o`` pulses in the cycle after the handshake of every ``ok`` outcome.
After an ``ok`` outcome, the next stripe job starts once the last rebuilt beat
has left the accumulator, so its member reads can overlap the write of the
rebuilt payload.
When the check fails, ``stres`` carries ``ok`` = 0 and ``ErrRebuildCrc`` is
logged with the job's context. Because CRC-32 is affine, a rebuild from
members that all passed their own checks passes too, so a failing check points
to a fault inside the block, such as a CRC outcome reported wrongly.

Member failure and the drain
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A member finish with any status other than OK ends the job at once: ``stres``
carries ``ok`` = 0, ``ErrStripeMembers`` is logged with the job's context, and
no further member is requested. A request already offered on ``mreq`` stays
offered until it is taken. Every member context of the job that has been
granted and has not finished gets an abort on ``mabort``, a context granted
after the failure included. The recovery sequencer must ignore an abort of a
context that is not running a member job or is already stopping, for two
reasons. An abort can be on its way when the member's finish is sent, and when
the context is then granted again to the request that was offered at the
failure, that new member gets an abort of its own as well.

Later payloads and finishes of the failed job's members are taken and
discarded. The next stripe job starts only when every member context of the
previous one has sent its finish, every request taken by the intake has been
granted and no abort is waiting, so no member of one stripe can meet the
next.

A reset drops the queue, the job and the member bookkeeping. While ``rst_ni``
is low, every valid and ready output of the unit is low.

Encoder (``ks_enc``)
~~~~~~~~~~~~~~~~~~~~

The encoder takes program descriptors into a queue, checks each one and
acquires its profile through its own acquire port of the profile unit. A job
that passes is sent to the encoding datapath (``ks_enc_core``) as an
``enc_job_t`` carrying the profile, its generation and geometry and the
parity structure (``parity_info_t``: shifts a and b and row r) from the
acquire answer, so the datapath never reads a later job's column map for an
earlier job. Every job, DESC_ERROR included, takes a place in the in-order
completion queue when the intake decides it, after its checks and its
acquire answer. The intake counts each job from its decision until its
completion leaves ``pcpl_valid_o`` and decides no further descriptor while
eight jobs are open, and the completion queue has eight places, so a job's completion is queued at its last plane beat even while
``pcpl_ready_i`` is held low.

``pdesc_ready_o`` is a flop loaded from ``CONTROL.ENABLE`` and the room in
the intake, so it follows the register one cycle late. A ``CONTROL`` write
takes effect in the cycle in which ``pready_o`` is high for it. After a write
that clears ``ENABLE``, ``pdesc_ready_o`` is low from the next cycle until
the enable is set again. In the write's own ``pready_o`` cycle it is as it
would be without the write, so a descriptor can still be accepted in that
cycle. After a write that sets ``ENABLE``, ``pdesc_ready_o`` stays low up to
and including the write's ``pready_o`` cycle and can rise in the next one.

The fetch stage issues the AR bursts of each job in order. It reserves room
for a whole burst in the input FIFO (192 beats, in RAM) before the burst's
AR handshake, so every R beat finds room. The CRC stage pops the FIFO, computes
the CRC-32 of the data part with ``ks_crc32``, replaces the bytes past the data
part with the CRC and zeros, makes the payload's last beat itself where the
data part does not reach it, and sends each payload beat to the datapath as
an ``enc_beat_t`` with ``last`` on the payload's final beat. Each whole payload
beat also goes to the codeword buffer. A last beat that the parity shares is
written only by the datapath's first codeword beat, which carries its payload
bits. A codeword whose R beats included an error is encoded like any
other and marked failed in the buffer.

The datapath keeps two column-map copies, each tagged with profile and
generation. At a job's arrival it fetches the map through the encoder's column
map port into the copy that is not in use, unless a copy already matches, and
an invalidate of the profile drops its copies. A column gearbox cuts the
payload beats into Z-bit block columns, joining the two beats of a column that
straddles a beat boundary. The accumulator takes one column at a time and
applies up to four of its circulants a cycle with four rotators into the
lambda registers, ``mb`` registers of ``MAX_Z`` bits. A parity solver forms
p_0 and the other parity columns from a copy of the lambdas, so the
accumulator starts the next job at once. A packer places the parity columns
after bit K and sends the codeword's beats from beat K / 256 (rounded down)
to the end of the plane, the first of them merged with the payload's last
beat, as ``enc_beat_t`` with ``last`` on the plane's last beat.

The codeword buffer has two slots of ceil(152 x ``MAX_Z`` / 256) beats in one
1R1W RAM. A slot is owned from the first payload beat of its codeword until
its last plane beat is accepted, or until its READ_ERROR completion is
queued. The output stage sends the request of the oldest complete codeword,
then its plane, and queues its completion when the last beat is accepted.

.. list-table:: ``ks_enc_core`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - ``enc_job_t``
     - Jobs in descriptor order, DESC_ERROR jobs left out. A job may arrive any time before its first payload beat
   * - ``beat_valid_i``, ``beat_ready_o``, ``beat_i``
     - in
     - ``enc_beat_t``
     - Payload beats, ceil(K / 256) a job, CRC included, bits from K up zero, ``last`` on the job's final payload beat
   * - ``parity_valid_o``, ``parity_ready_i``, ``parity_o``
     - out
     - ``enc_beat_t``
     - Codeword beats from beat floor(K / 256) to ceil(N / 256) - 1 of each job, ``last`` on the plane's last beat
   * - ``map_req_valid_o``, ``map_req_ready_i``, ``map_req_profile_o``, ``map_valid_i``, ``map_ready_o``, ``map_i``
     - out, in
     - ``colmap_beat_t``
     - Column map fetch from the profile unit
   * - ``inval_valid_i``, ``inval_profile_i``
     - in
     - ``profile_t``
     - Invalidate pulse from the profile unit

The profile unit serves the encoder as a second client. Its program acquire
port (``enc_acq_*``) answers each request with an ``enc_acquire_rsp_t`` one
cycle after the handshake, in order: ``ok`` when the profile is valid and
encodable, the valid bit (which is clear while the profile is open for
loading), the encodable bit, the generation, the geometry and the parity
structure. The encoder reports cause 1 when ``valid`` is clear and cause 5
when ``valid`` is set and ``ok`` is clear. An ``ok`` answer raises the use count by one, and the program
release port (``enc_rel_*``) lowers it. Both acquire ports are served in the
same cycle when both are offered, and each raises the count. The encoder's
column-map port is the last of the unit's map ports and takes its turn in
their round-robin.

Health monitor (``ks_health``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The health monitor is built from ``ks_health_events`` (the event FIFOs, the
arbiter, the copy of W and the block of each event), ``ks_health_score`` (the
score pipeline) and ``ks_health_table`` (the table pipeline, the floors, the
pending walk, the sweep and the refresh queue). Inside the table,
``ks_health_way_select`` holds the update stage's four-way compare and way
pick, and ``ks_health_sets`` holds the set memory with its registered write.
The monitor's parameter ``HEALTH_SETS`` is 1,024 in the enterprise build and
256 in the client build.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``cfg_i``
     - in
     - ``health_cfg_t``
     - Settings of ``HEALTH_CTRL.ENABLE`` and the threshold and weight registers
   * - ``clear_i``
     - in
     - pulse
     - The clear, one cycle, in the cycle in which ``pready_o`` is high for the write
   * - ``wl_bits_i``
     - in
     - 5 bits
     - ``TRACKER_SPLIT.WL_BITS``, copied at a clear
   * - ``status_o``
     - out
     - ``health_status_t``
     - Sweep busy and the largest floor, from flops
   * - ``sense_valid_i``, ``sense_ready_o``, ``sense_i``
     - in
     - ``health_sense_t``
     - One push per flash request handshake. ``sense_ready_o`` is a flop that falls only after a push, and the source makes a handshake only while it is high
   * - ``hdec_valid_i``, ``hdec_ready_o``, ``hdec_i``
     - in
     - ``health_decode_t``
     - The same, per completion handshake that makes a decode event
   * - ``mdec_valid_i``, ``mdec_ready_o``, ``mdec_i``
     - in
     - ``health_decode_t``
     - The same, per member finish that makes a decode event
   * - ``erase_valid_i``, ``erase_ready_o``, ``erase_i``
     - in
     - ``health_erase_t``
     - Erase notifications from the register file
   * - ``refresh_valid_o``, ``refresh_ready_i``, ``refresh_o``
     - out
     - ``refresh_req_t``
     - The refresh request stream of the top
   * - ``lost_o``
     - out
     - 13 bits
     - Requests lost in this cycle, for ``STAT_REFRESH_LOST``

Inside, ``ks_health_events`` hands the table one ``health_op_t`` (of
``ks_health_pkg``) in cycle c + 3 for an event taken in cycle c, after
``ks_health_score`` has formed its score, and ``ks_health_table`` queues the
request of that op in cycle c + 8. The table has no ready: it takes one op
every cycle whatever the sets, by forwarding each set that an earlier op is
still updating. Its sets live in ``ks_ram_1r1w`` with one read and one write
a cycle. The pending walk and the sweep use the cycles in which no op arrives.

LLR adaptation (``ks_adapt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptation unit is built from ``ks_adapt_frame`` (frame tracking, the index
buffer and the payload credit), ``ks_adapt_count`` (the population counts),
``ks_adapt_queue`` (the four frames awaiting their verdicts),
``ks_adapt_bins`` (the bins, adds, decay writes, the sweep and the bin read
window) and ``ks_adapt_update`` (the update arithmetic and the set writes).
``ks_adapt`` holds the clear and disable logic and the status. Its parameters
are ``HOST_CTX`` and ``MAX_Z``. Cycle numbers below count from the tap
handshake named in each row. The rules of `LLR adaptation`_ are not repeated.

.. list-table:: ``ks_adapt``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``cfg_i``
     - in
     - ``adapt_cfg_t``
     - Settings of the adaptation registers, from flops of the register file
   * - ``clear_i``
     - in
     - pulse
     - The clear, in the cycle in which ``pready_o`` is high for the write, never while ``status_o.sweep_busy`` is set
   * - ``status_o``
     - out
     - ``adapt_status_t``
     - ``SWEEP``, ``UPDATE``, ``QUEUE`` and ``LAST_KEY``, from flops
   * - ``stat_o``
     - out
     - ``adapt_stat_t``
     - Frames added (at the bin write), frames dropped (0 to 5 in a cycle) and updates started, from flops one cycle after they happen
   * - ``reg_req_valid_i``, ``reg_req_i``
     - in
     - ``reg_req_t``
     - ``ADAPT_BIN_ADDR`` and ``ADAPT_BIN_DATA`` accesses, one at a time, a one-cycle pulse each
   * - ``reg_rsp_valid_o``, ``reg_rsp_o``
     - out
     - ``reg_rsp_t``
     - One pulse per access. ``ADAPT_BIN_ADDR`` is answered two cycles after the request and ``ADAPT_BIN_DATA`` two cycles after the unit serves the read
   * - ``disp_valid_i``, ``disp_i``
     - in
     - ``adapt_disp_t``
     - Tap of the soft decoder's dispatch handshake
   * - ``res_valid_i``, ``res_converged_i``
     - in
     - 1, 1
     - Tap of the soft decoder's result handshake and its ``converged`` bit. A result comes at least three cycles after its frame's dispatch, because the credit of a counted frame is taken from the room of the cycle before (the decoder loads for at least eight cycles)
   * - ``row_valid_i``, ``row_i``
     - in
     - ``adapt_row_t``
     - Tap of the soft decoder's staging read request handshake, its ``plane`` and ``beat``
   * - ``row_data_valid_i``, ``row_data_i``
     - in
     - ``beat_t``
     - Tap of the staging read data returned to the soft decoder, in request order, at most eight requests outstanding
   * - ``pay_valid_i``, ``pay_i``
     - in
     - ``payload_beat_t``
     - Tap of the soft decoder's payload beat handshake
   * - ``verd_valid_i``, ``verd_i``
     - in
     - ``adapt_verdict_t``
     - Tap of the verdict handshake from the post-decode check to the recovery sequencer, ``pass`` = ``crc_ok`` and ``write_ok``. For a counted frame whose last payload beat handshake is in cycle t, the verdict must come in t + 2 or later, because the frame's counts reach its queue entry in t + 4 and a verdict is matched three cycles after its handshake. The post-decode check gives t + 4 at the earliest, two cycles later than needed: the beat passes its W queue, the write response follows the last W beat, and the verdict leaves through the response queue and its own register. No verdict of a context may come from the cycle before to the cycle after the first payload beat handshake of a counted frame of that context, or it would be matched with the new entry. This holds because the recovery sequencer dispatches a context's next decode only after it has taken the context's verdict, and a soft frame's first payload beat comes hundreds of cycles after its dispatch
   * - ``credit_o``
     - out
     - 1
     - Payload credit to the soft decoder, a flop: high when the decoder's current frame is not counted or a queue entry is free
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - out
     - ``llr_write_t``
     - Set writes to the profile unit, one per profile of the updated key's group in ascending order, ``key.profile`` the profile and ``mask`` the written indices

The unit never stalls a tap, and a tap carries at most one transfer a cycle.
It asserts that the index buffer is never written while it is read, that a
frame opens a queue entry only when one is free, that a frame's counts are
complete before its verdict is matched, that no verdict of a context is on
its way to the match when a frame of that context takes an entry, that a
verdict whose context holds a waiting entry finds it, that no two entries
hold the same context, that no add reaches the bins while the sweep runs, and
that every value in a set write is within -15 to +15.

.. list-table:: ``ks_adapt_frame``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``enable_i``, ``mask_i``, ``group_i``
     - in
     - 1, 16, 16 x ``media_group_t``
     - From ``cfg_i``, looked at in the dispatch cycle
   * - ``sweep_i``, ``flush_i``
     - in
     - 1, pulse
     - ``SWEEP`` status, and the clear or disable cycle. A frame dispatched while ``sweep_i`` or ``flush_i`` is high is not counted, and ``flush_i`` drops the current frame when it has no entry yet
   * - ``disp_*``, ``res_*``, ``row_*``, ``row_data_*``, ``pay_*``
     - in
     -
     - The taps of ``ks_adapt``
   * - ``room_i``
     - in
     - 1
     - From ``ks_adapt_queue``: a queue entry is free
   * - ``credit_o``
     - out
     - 1
     - The payload credit, registered from ``room_i`` and the current frame's counted bit
   * - ``open_valid_o``, ``open_tag_o``, ``open_key_o``
     - out
     - 1, ``adapt_tag_t``, ``adapt_key_t``
     - In cycle t + 1 for the first payload beat handshake in t of a frame that is still counted
   * - ``beat_valid_o``, ``beat_last_o``, ``beat_data_o``, ``beat_index_o``, ``beat_bits_o``
     - out
     - 1, 1, ``beat_t``, ``beat_t [2:0]``, 9 bits
     - In cycle t + 1 for each payload beat handshake in t of a counted frame: the decoded bits, bit-planes 0 to 2 of the beat's soft indices read from the index buffer (plane 2 zero for S = 3), and the number of payload bits in the beat, min(256, K - 256b)
   * - ``drop_o``
     - out
     - 1
     - A counted frame without an entry is dropped: at its result handshake when not converged, or at ``flush_i``

The index buffer holds one frame: three single-port RAMs (``ks_ram_sp``), one
per bit-plane, of ceil(152 x ``MAX_Z`` / 256) rows of 256 bits (152 rows in the
enterprise build, 76 in the client build), written at the returned row's beat
for a counted frame and read at the payload beat's number. One frame suffices
because the soft decoder accepts the next dispatch only after the previous
frame's last payload beat or failed result, and the next frame's first staging
row returns at least eight cycles after that dispatch, while every row of the
previous frame is read in the cycle of its payload beat's handshake.

.. list-table:: ``ks_adapt_count``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``beat_*``
     - in
     -
     - The beats of ``ks_adapt_frame``, one a cycle at most
   * - ``done_valid_o``, ``counts_o``
     - out
     - 1, ``frame_counts_t``
     - The frame's 16 counts, in cycle t + 4 for the last payload beat handshake in t

For every beat and every soft index i the unit counts the payload bits whose
index is i, and those among them whose decoded bit is 1, with two pipelined
stages of 256-bit population counts, and adds them to the frame's counts in
the third stage.

.. list-table:: ``ks_adapt_queue``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``open_*``
     - in
     -
     - From ``ks_adapt_frame``: allocate an entry, which takes the counts of the next ``done_valid_i``
   * - ``done_valid_i``, ``counts_i``
     - in
     - 1, ``frame_counts_t``
     - From ``ks_adapt_count``
   * - ``verd_valid_i``, ``verd_i``
     - in
     - ``adapt_verdict_t``
     - The verdict tap, registered and delayed by two more stages, and matched by context in cycle v + 3
   * - ``flush_i``
     - in
     - pulse
     - Marks every entry dropped and frees the passed entries. A verdict still in the stages frees its dropped entry at its match
   * - ``add_valid_o``, ``add_ready_i``, ``add_key_o``, ``add_counts_o``
     - out
     - 1, 1, ``adapt_key_t``, ``frame_counts_t``
     - Frames to add, in verdict order. A passed verdict in cycle v is offered from cycle v + 3. ``add_valid_o`` is low in the cycle of ``flush_i``
   * - ``room_o``, ``queued_o``
     - out
     - 1, ``AdaptQueueW`` bits
     - A free entry, and the entries held, from flops
   * - ``drop_o``
     - out
     - ``AdaptDropW`` bits
     - Frames dropped in this cycle: a failed verdict of an entry not yet dropped, and every entry not yet dropped at ``flush_i``

.. list-table:: ``ks_adapt_bins``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``enable_i``, ``window_i``, ``decay_clear_i``
     - in
     - 1, ``WindowW``, 1
     - From ``cfg_i``
   * - ``clear_i``
     - in
     - pulse
     - Start the sweep once the bins are free, and start no update from this cycle until the sweep ends
   * - ``add_valid_i``, ``add_ready_o``, ``add_key_i``, ``add_counts_i``
     - in
     -
     - An add taken in cycle a reads the line in a, writes it in a + 2 and compares its total in a + 3. ``add_ready_o`` is high while the bins are free and no bin read is waiting
   * - ``upd_start_o``, ``upd_key_o``, ``upd_line_o``
     - out
     - pulse, ``adapt_key_t``, ``bin_line_t``
     - An update is due, in cycle a + 3, with the line as written
   * - ``upd_done_i``
     - in
     - pulse
     - From ``ks_adapt_update``. The decay write of the updated key follows in the next cycle, and the bins are free after it
   * - ``reg_*``
     - in, out
     -
     - The bin read window of ``ks_adapt``. A waiting ``ADAPT_BIN_DATA`` read is served in the first cycle in which the bins are free and no sweep runs, and goes ahead of an add in that cycle
   * - ``sweep_o``, ``added_o``
     - out
     - 1, pulse
     - The sweep runs or a clear waits for it (from the cycle after ``clear_i``), and a frame was added (the bin write)

The bins are 128 lines of ``bin_line_t`` (384 bits) in one ``ks_ram_sp``, at
the key as address.

.. list-table:: ``ks_adapt_update``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Contract
   * - ``start_i``, ``key_i``, ``line_i``
     - in
     - pulse, ``adapt_key_t``, ``bin_line_t``
     - An update, in cycle u. ``group_i``, ``min_count_i`` and ``gain_i`` are taken in the same cycle
   * - ``group_i``, ``min_count_i``, ``gain_i``
     - in
     -
     - From ``cfg_i``
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - out
     - ``llr_write_t``
     - Set write k is offered in cycle u + 13 (k = 0) or in the cycle after write k - 1 was taken
   * - ``done_o``
     - out
     - pulse
     - In the cycle the last set write is taken, or in cycle u + 12 when no profile is in the key's group
   * - ``busy_o``
     - out
     - 1
     - From u + 1 until ``done_o``. ``ADAPT_STATUS.UPDATE`` is set from u + 1 through the cycle of ``done_o``, and reads 0 in the decay write

The arithmetic of `Update rule`_ is pipelined over the twelve cycles from u:
the differences n0_i, the class sums, 18 logarithms of up to 27-bit arguments
(a leading-one detect and a four-bit select), the eight differences d_i, eight
10 x 8-bit products, and the rounding and clip.

Taps and connections in ``ks_ldpc``
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - ``ks_adapt`` port
     - Driven from
   * - ``disp_valid_i``, ``disp_i``
     - ``sdisp_valid && sdisp_ready`` between the recovery sequencer and the soft decoder, and ``sdisp``: ``ctx``, ``profile``, ``page_type``, ``bucket`` and ``seven`` = (``strobes`` == 7)
   * - ``res_valid_i``, ``res_converged_i``
     - ``sres_valid && sres_ready`` and ``sres.converged``
   * - ``row_valid_i``, ``row_i``
     - ``rd_req_valid && rd_req_ready`` of the soft decoder's staging port (``SoftReader``), and ``plane`` and ``beat`` of its ``rd_req``
   * - ``row_data_valid_i``, ``row_data_i``
     - ``rd_data_valid`` and ``rd_data`` of the same port
   * - ``pay_valid_i``, ``pay_i``
     - ``pay_valid && pay_ready`` of payload source ``SoftSrc`` at the post-decode check, and its ``pay``
   * - ``verd_valid_i``, ``verd_i``
     - ``verd_valid && verd_ready`` between the post-decode check and the recovery sequencer: ``verd.ctx``, and ``pass`` = ``verd.crc_ok && verd.write_ok``
   * - ``credit_o``
     - ``pay_credit_i`` of the soft decoder
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_o``
     - ``llr_wr_valid_i``, ``llr_wr_ready_o`` and ``llr_wr_i`` of the profile unit, whose ``llr_wr_allow_i`` is ``adapt_cfg.mask``
   * - ``cfg_i``, ``clear_i``, ``status_o``, ``reg_*``
     - The register file's ``adapt_cfg_o``, ``adapt_clear_o``, ``adapt_status_i`` and ``adapt_req_*`` / ``adapt_rsp_*``
   * - ``stat_o``
     - Field ``adapt`` of the statistics events
