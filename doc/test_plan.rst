Test plan
=========

The block is verified by one transaction-level reference model and the tests
that use it, both written from the specification without reading the RTL.
The hardest units also have testbenches of their own (`Unit testbenches`_).
Every test is self-checking, runs on a fixed seed from random initial state
with assertions on, and stops on a cycle watchdog when the block hangs.

Top-level tests
---------------

The top-level testbench (``dv/top``) drives the descriptor stream, APB and the
flash data stream through bus-functional models, and takes completions, AXI4
writes and flash requests with random backpressure. A channel sequencer model
holds each read for a latency in the tR range and interleaves the beats of many
reads, hard and soft. Faults (error beat, short or long plane, stale or
unexpected beat) and holds can be put on every read of a row, on its read
number k, or on its first soft read. The channel model also checks the read
tag of every request it takes. The first request of a context after reset must
carry sequence number 1, and each later one the number of the context's
previous request plus one, modulo 16, across jobs. A read that the block
abandons at its timeout keeps its number, and only a reset starts the
numbering again. A mismatch is an error that names the context and the
expected and seen numbers. The testbench takes ``rst_ni`` from high
to low just after time zero, so the asynchronous assert of the reset
synchronizer is an event, and the design's assertions are on from the first
clock.

Behind the channel model sits the NAND die model. ``ks_nand_vt_pkg`` gives each
cell a threshold voltage from per-state Gaussian distributions (TLC or QLC with
a Gray code, state 0 erased), drawn from a hash of the die, row, codeword index
and cell, so every read of a cell sees the same voltage. A die has a noise
level and a common shift of its programmed states, and a block has a retention
drift that moves each state down in proportion to its level. A read senses the
cell at the page type's read levels moved by the request's offsets, and a soft
read of S strobes senses it at offset + k x spacing for k from -(S - 1) / 2 to
(S - 1) / 2, one plane per strobe, so the hard and soft reads of a page agree.
``ks_nand_pkg`` holds the programmed pages and serves the channel model from
the voltage model.

A frame's bits never depend on when its read is served. Verilator keeps one
``$urandom`` stream for the whole simulation, so a draw from it depends on every
draw made before it, including those of the channel, AXI, APB and descriptor
models. Only timing is drawn from that stream: read latency, the interleave of
beats, backpressure, descriptor gaps, the delays a test waits, and the times
and values of the ``random_mix`` setting changes. Everything else comes from
private xorshift streams in ``ks_tb_pkg``, seeded by a hash of the test seed
and the fields below.

.. list-table::
   :header-rows: 1

   * - Stream
     - Seed fields
     - Draws
   * - Job
     - Tag and number of the next job the test queues
     - Every draw the test makes between queueing the previous job and this
       one: die, page type, codeword index, descriptor offsets, bucket,
       payload position, codeword choice, forced planes (erased and garbage
       planes), faults and their beat numbers
   * - Read
     - Tag, die, row, codeword index, page type, host or member context, and
       read number
     - The filler beats of a long plane, and the data, plane index and last
       flag of an error beat or of the stray beat that a stale or wrong-plane
       fault sends
   * - Injected beat
     - Tag, plane and the number of the beat among those the test injects
     - The data of a beat that a test injects with no read behind it
   * - Program
     - Tag and number of the program job the test queues
     - Die, codeword index, page type, source position and the data part,
       which fills every byte of its last beat

A host read takes its job's tag and the job's own read number (0 for the first
read). A stripe member read takes the tag of the stripe's job and the number of
earlier reads of its own die, row, codeword index and page type. The cell
voltages need no stream, because they come from the hash described above. Note
that ``$urandom(seed)`` is not used, because in Verilator it reseeds the shared
stream.

``+timing_salt=N`` discards N draws of the shared stream at time zero, which
moves every timing draw and nothing else. With ``TIMING_CHECK=1``,
``dv/top/run.sh`` runs each test a second time with a salt of 7919. Both runs
write a digest of every read's request (offsets, strobes, spacing) and of every
beat it sends, and the test fails if two reads of the same job, die, page and
read number asked for the same request and carry other data, if no read could
be compared, if the salted run took as many cycles as the first, or if
either run fails. ``REUSE_BUILD=1`` runs from the last build of the folder.

The scoreboard holds the escalation rule of the specification. For each job it
replays the rule over the reads that the channel returned, decoding each with
the bit-exact hard and soft reference decoders, and checks every flash request
(offsets, strobe count, spacing, plane length, read budget)
and every completion field. Where the outcome depends on timing that the ports
do not show, the model keeps every reading that is still consistent with what
it has seen and drops the others at each request and completion. These are
the tracker answers (an update of another job may or may not have landed
before a lookup), the settings taken by a decode or a decision near a register
write, and a read that ends inside the read-timeout window. A tracker update
leaves the sequencer before its job's finish, so the model takes it to have
landed 32 cycles after the completion at the latest. A lookup may miss an entry
that was written only when more than four keys of its set have been written
since the last clear, because the order of the other set members' updates is
not seen at the ports. A read that
ends inside the window may log its own cause, ``ErrReadTimeout`` or both, and
at least one of them must be logged. The scoreboard also checks the written
memory, that every job completes exactly once, that no OK completion carries
data whose CRC does not match, and that no more than ``RECOVERY_PER_DIE`` host
contexts of one die are in recovery at once. A job counts as in recovery from
its second read request to the end of its last read, which is never longer than
the block holds it, so the check cannot fail a correct design.

The program path has its own models. The program descriptor driver and the
program completion monitor work like their read-path counterparts, with
random gaps and backpressure. The AXI slave memory answers read bursts from
the same buffer memory as the writes, in order, after a latency drawn from a
range that a test sets (200 cycles fixed for ``program_throughput``), with
random or fixed gaps between R beats, and with SLVERR or DECERR on the beats
that a test names by address. It checks every AR (``arid`` 0, ``arsize`` 5,
INCR, ``arcache`` 0011, ``arprot`` 0, at most 16 beats, no 4 KiB crossing,
32-byte aligned) and drops every burst in flight at a reset. Bytes that the
test never wrote read as a hash of their address, so the bytes of a last
beat past the data part carry garbage that the encoder must ignore. The
channel model takes program requests and plane beats with random
backpressure, pairs the n-th request with the n-th plane, checks the plane
length against ``plane_beats``, ``pd_tlast_o`` on the last beat only and no
plane beat ahead of its request, and stores the plane in the die model at the
request's die, row, codeword index and page type, where a later read finds it
through the threshold-voltage model. At a reset it drops every request and
plane it has not taken whole.

The program scoreboard (``dv/ref/ks_ref_prog_pkg.sv``) decides each
descriptor's outcome when it is taken, checking the causes in the order of the
specification, and encodes the data part that the test placed at ``src`` with
the reference encoder. It checks that read bursts continue the data part of
the oldest job still to be read in descriptor order, that each program
request is the next job in descriptor order whose R beats have all returned
with no error response, with every field as given, that each plane matches
its request's reference codeword bit for bit, bits from N up included, and
that completions leave in descriptor order with the expected status and CRC,
after the plane's last beat for OK and after the last R beat for
READ_ERROR. Each DESC_ERROR and READ_ERROR completion adds its expected log
entry (``ErrDescriptor`` with bit 19 and the cause, ``ErrProgRead`` with the
response of the first failing beat), and each completion its count in
``STAT_PROG_CPL``. At the end of every test each program job must have
completed exactly once. The program tests also check that ``rready_o`` is
high from the fifth clock edge after ``rst_ni`` rises. A programmed page is read back
with a read descriptor that names its die, row, codeword index and page type,
and the read-path scoreboard then expects the reference codeword.

``dv/top/run.sh BUILD_DIR ent|cli`` runs them. Each test runs on both builds
unless noted.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``regs``
     - Identification, capabilities and reset values of every register, read-only and unmapped accesses with PSLVERR, the error log and the interrupt
   * - ``prof_load``
     - Profile load through APB, every refusal of an entry, COMMIT and OPEN with its error log entry, and the geometry limits of the build
   * - ``clean``
     - Clean reads complete OK with 0 iterations and the payload written
   * - ``correctable``
     - Reads with errors that the hard decoder corrects, under several threshold and iteration settings
   * - ``uncorrectable``
     - Reads with too many errors complete UNCORRECTABLE with the final syndrome weight and nothing written
   * - ``mixed_z``
     - Z = 32 jobs interleaved with Z = 256 jobs (Z = 128 in the client build) on every decoder
   * - ``z48``
     - A Z = 48 profile with a partial last payload beat and plane padding
   * - ``desc_error``
     - Every DESC_ERROR cause and the order in which the causes are checked
   * - ``erased``
     - Erased pages at and around ``ERASED_THRESH``
   * - ``erased_run``
     - A long run of erased pages and flash errors, then normal traffic, with the slot pool full again at the end
   * - ``flash_error``
     - Error beats at the start, middle and end of a plane complete FLASH_ERROR
   * - ``wrong_length``
     - Short and long planes complete FLASH_ERROR once the read has ended
   * - ``stale_beats``
     - Stale and unexpected beats are dropped and logged, and nothing is corrupted
   * - ``write_error``
     - SLVERR and DECERR write responses complete WRITE_ERROR
   * - ``miscorrect``
     - Planes that converge to a wrong codeword complete UNCORRECTABLE on the CRC, never OK
   * - ``reload``
     - An OPEN of a profile in use is refused with PSLVERR, is accepted after its jobs complete, and jobs on the reloaded matrix decode with it
   * - ``slot_pressure``
     - More jobs than usable slots with a slow channel, every job completes exactly once
   * - ``max_inflight``
     - Every host context busy at once (256 in the enterprise build, 64 in the client build), seen in ``STATUS``
   * - ``timeout``
     - A read answered after its timeout completes FLASH_ERROR, holds its context until the plane lands, and a job issued at once on the same profile completes with its own data
   * - ``reset_mid``
     - Reset with reads and bursts in flight, then a descriptor and an APB access in the first cycle after reset, and every later completion checked
   * - ``random_mix``
     - Random traffic with every kind of error
   * - ``release_race``
     - Slot releases of erased, failed and timed-out reads meet new slot requests many times, with 6 and then 3 unreserved slots, and every job completes exactly once
   * - ``cpl_backpressure``
     - The completion port is held low until the block stops taking descriptors, then opened in short windows, and every completion arrives exactly once
   * - ``throughput``
     - Enterprise build only: corrected payload rate for Z = 256, ``kb`` = 140, with the channel latency in the tR range and die noise set so that the frames that complete OK take at least three iterations on average. Prints the rate together with that average, and fails if the average is below 3.0 or the rate below 9 GB/s. Over the same window it also prints, from signals inside the block, each hard decoder's load, decode and unload cycles, what its idle core waits for, its decodes and failed decodes, the converged decodes by iteration count, the failed decodes that repeat a state of their frame, the mean and peak of contexts held, slots held, reads waiting for a slot, reads granted and not issued, reads in the channel, planes waiting for a decoder and W beats queued at the AXI master, and the busy share of the flash data input and of the W channel. It runs on seed 131, and as ``throughput_2`` to ``throughput_5`` on seeds 132, 231, 331 and 431 (`Read rate by seed`_)
   * - ``timeout_window``
     - Reads that end inside the read-timeout window, some with error beats and short planes, complete by either outcome with one or both of the matching log entries
   * - ``log_saturate``
     - The error log filled with 32 entries, then 65,835 more refused accesses (unmapped reads and writes, read-only writes and refused values), so that the lost count of ``ERRLOG_STATUS`` passes its largest value. The count must read 0xFFFF, be cleared by that read and count from zero again, the log must hold the 32 oldest entries in order, and a new entry must be kept once the log is read empty. ``IRQ_STATUS`` must show the overflow without a new entry while the log is full
   * - ``write_map``
     - A write to each of the 4,096 APB addresses, aligned or not. A writable register gets its own value back and must accept it, and every other write must end with PSLVERR, the log entry that the register map names (``ErrApbUnmapped`` with the write bit, ``ErrApbReadOnly``, or ``ErrProfileState`` for an entry with no load open) and no change to any register, which is checked against a snapshot of every readable register after each 512 addresses. A write to ``ERRLOG_DATA`` must not pop the head, and a write to ``ERRLOG_STATUS`` must not clear the lost count. ``PROF_CMD``, ``LLR_DATA`` and ``ADAPT_BIN_DATA`` are left out, because an access to them acts, and ``ADAPT_BIN_DATA`` is also left out of the snapshot, because a read advances ``ADAPT_BIN_ADDR``. The adaptation registers are written with their own values like the others. The health registers follow the same rules: ``HEALTH_CTRL`` is also written with ``CLEAR`` set, which must read back without it and end its sweep with ``HEALTH_STATUS`` as before, and one ``HEALTH_ERASE`` write of a random block must read back 0, let ``WALK`` fall and add one to ``STAT_ERASES``. In the client build a ``HEALTH_ERASE`` with die 32 must be refused with ``ErrApbValue``
   * - ``rec_regs``
     - Reset values and read-back of the recovery, soft-read, tracker and retry table registers, every refused value with PSLVERR and ``ErrApbValue`` (``READ_BUDGET`` of 0 and above 12 included) with the register kept, read-only counters, and a tracker clear with ``TRACKER_STATUS.BUSY`` seen and cleared
   * - ``recovery_bound``
     - Jobs on dies with noise of 8 DAC steps and states shifted by 4, a hard decoder limited to two iterations, retry entries 7 to 10 steps from the optimum and a valley step of 2, so the valley lies two steps from the first read. Every job must finish within 12 reads of its own whatever its status, counted both in its completion and in its flash requests, and every job must complete OK, at least three quarters by soft decode. Jobs of a key held past a tracker update make a history read at the offsets of a finished job of their key. Prints each job's completion and the largest read count. It runs on seed 141, and as ``recovery_bound_2`` and ``recovery_bound_3`` on seeds 241 and 341, which fail and are listed in ``dv/top/known_failing.txt``
   * - ``rec_steps``
     - Retry, history, valley and soft decode each succeed for some jobs, and a later job of a key reads first at the tracker's offsets and completes OK at the first read
   * - ``valley_edges``
     - A valley walk that stops at each end of an offset range of [-8, 8], one that stops with one read left under a budget of 6, and a budget of 8 where the retry step stops after two reads
   * - ``valley_start``
     - A retry entry at the low end of an offset range of [-8, 8] that scores better than the first read, so that the valley search must probe upward first (its first valley read at -6 with a step of 2)
   * - ``valley_wide``
     - A valley step of 127 over the full offset range [-128, 127]. From a best point of 0 both probes are read, at -127 and 127. From a retry entry at -8 the downward probe would leave the range, so the first valley read is at 119
   * - ``fairness``
     - ``RECOVERY_PER_DIE`` = 1: one host context of a die in recovery at a time, failures of one die served in order, and two dies recovering at once
   * - ``rec_flash_errors``
     - An error beat on a retry read, an error beat, a short plane 1, a long plane 5 and a timeout on seven-strobe soft reads, and a short hard plane, each end FLASH_ERROR after all planes or the error beat. A short soft plane with every other context busy is followed by a job that takes the same context and completes by its own data
   * - ``soft_settings``
     - ``SOFT_READ`` changed from seven strobes to three and both LLR sets rewritten while six seven-strobe reads are held. The held reads are decoded as seven-strobe reads with the new seven-strobe set, and later jobs read three strobes
   * - ``soft_interleave``
     - Soft reads of one-, two- and three-beat planes (profiles ``z32_n8``, ``z32_n16`` and ``z32``) interleaved beat by beat at full channel rate, every soft decode matched bit for bit
   * - ``soft_rate``
     - Enterprise build only: share of cycles in which a soft-plane beat offered to the block is taken, with hard traffic running. Hard jobs are kept in flight for as long as a soft read waits or streams at the channel, because the first hard jobs end before recovery reaches the soft reads. Fails below 0.9, or when fewer than half of the offered soft-plane beats have a hard read sending beats beside them. In ``make test`` on 0c73486 it measured 0.941 (9,120 soft-plane beats taken in 9,687 offered cycles, with a hard read sending beats in 0.888 of them)
   * - ``rec_stats``
     - Every statistics counter against the model's counts after a mix of first-read, retry, valley and soft successes, flash errors and timeouts, then ``STAT_CLEAR`` and counting again. Tracker hits must lie between the lookups that surely hit and those that may have hit, and hits plus misses must equal the lookups
   * - ``program_readback``
     - Random data parts programmed on four lifting factors (Z = 256, 32, 48 and 144, or 128, 32, 48 and 96 in the client build) with backpressure on every program stream and random R latency and gaps. Every programmed page is read back through the read path, the first half while the second half is programmed, and must complete OK with the reference payload and its CRC
   * - ``program_interleave``
     - Z = 32 programs between Z = 256 programs of two profiles in turn (Z = 128 and a Z = 64 profile in the client build), beside plain reads and reads that need retry, valley search and soft decode. Every program must complete OK and read back OK, and at least four of the recovery reads must succeed after escalation
   * - ``program_read_error``
     - SLVERR and DECERR on the first, middle and last beat of a data part, on both a Z = 32 profile and the largest profile, and one codeword with two failing beats. A tenth of the other beats answer EXOKAY. Each failed codeword completes READ_ERROR with ``ErrProgRead`` and sends nothing, and every good program after it is read back OK, which shows that its plane landed at its own request's address. ``STAT_PROG_CPL`` is then cleared with ``STAT_CLEAR`` and must count one OK and one READ_ERROR completion from zero
   * - ``program_desc_error``
     - Every DESC_ERROR cause with its ``ErrDescriptor`` entry: die (client build only, because the 7-bit die field cannot reach 128), source alignment, a profile never loaded, a profile open for loading and a valid profile that is not encodable, each also paired with a later cause that must not be the one reported. They queue behind three large jobs held at the channel, and no completion may leave until those complete
   * - ``program_profile_open``
     - OPENs refused with PSLVERR and ``ErrProfileBusy`` while program jobs hold their profiles, nothing changed by them, then an OPEN accepted after the jobs complete. ``PROF_ENCODABLE`` is checked after reset, each load, an OPEN and an ABORT. Programs on the reloaded profile use its new matrix and read back OK, and a program on the aborted profile ends DESC_ERROR
   * - ``program_reset``
     - Reset with reads, read bursts and program requests in flight, in the second round also with a plane part sent. A program descriptor, a read descriptor and an APB access are presented in the first cycle after reset. Both descriptors end DESC_ERROR, because reset cleared the profiles, and programs and reads after the reset are checked as usual and read back
   * - ``program_throughput``
     - Enterprise build only: cycles per codeword on the Z = 256, ``kb`` = 140, ``mb`` = 12 profile of degree-4 payload columns, with a read latency of exactly 200 cycles, no R gaps, no backpressure and 48 descriptors queued, measured between plane ends after the first eight codewords. It runs on one profile and on two such profiles in turn, prints both figures and fails above 211 cycles
   * - ``program_boundary``
     - Data parts that end on a beat boundary (Z = 144, ``kb`` = 130, enterprise build only, and Z = 96, ``kb`` = 11), an empty data part (Z = 32, ``kb`` = 1, ``mb`` = 3) and a CRC that crosses a beat boundary (Z = 48), each followed by more program jobs and an OPEN of its profile that must be accepted. Every page is read back OK with ``ERASED_THRESH`` lowered, because the all-zero codeword of the empty data part is N zeros
   * - ``program_enable``
     - ``CONTROL.ENABLE`` cleared after three of ten queued program descriptors are taken, with backpressure on every program stream. No descriptor may be taken after the write's ``pready_o`` cycle, and every job already taken must complete while the enable stays clear. The rest are taken once it is set. The enable is then cleared and set at random intervals while 24 programs run, a fifth of them with SLVERR or DECERR on their first beat. A monitor of the APB pins follows every ``CONTROL`` write of the test. ``pdesc_ready_o`` and ``desc_ready_o`` must be low in every cycle from the one after the ``pready_o`` cycle of a clearing write to the ``pready_o`` cycle of the write that sets the enable again, over at least four windows. Each ready must also be high in the ``pready_o`` cycle of at least one clearing write, so the check fails on a ready that falls a cycle early as well as late. Every good page is read back OK
   * - ``program_cpl_held``
     - The completion port held closed behind a misaligned job, a job whose last beat answers SLVERR and a good job. The good plane must still be sent, and before any completion leaves ``STAT_PROG_CPL`` must read zero, ``PROF_VALID`` must show no profile in use, both error log entries must be in the log and an OPEN of the profile must be accepted. The completions then leave in order. A second round resets the block with completions waiting at the closed port, read bursts open and a plane part sent, presents a program descriptor and a ``PROF_VALID`` read (which must return 0) in the first cycle after reset, and checks the traffic after it and its read-back.
   * - ``program_no_acquire``
     - Descriptors on profile 1 with a misaligned source (and, in the client build, a die out of range) queued behind two jobs held at the channel, followed by a good job on profile 2. Once profile 2 shows a use, which shows that the bad descriptors ahead of it have been checked, ``PROF_VALID`` must show profile 1 unused and an OPEN of profile 1 must be accepted while the bad descriptors wait. They then complete DESC_ERROR with their own causes, in order behind the held jobs
   * - ``program_boundary_error``
     - SLVERR or DECERR on the last fetched beat, the first beat (with a second failing beat whose response must not be logged) and a middle beat of data parts that end on a beat boundary (Z = 144, ``kb`` = 130, enterprise build only, and Z = 96, ``kb`` = 11) or put the CRC across one (Z = 48), each followed by jobs with an empty data part and good jobs, with a tenth of the other beats answering EXOKAY. Each failed job completes READ_ERROR, an OPEN of the profile is accepted after them, and every good page is read back OK
   * - ``program_open_race``
     - A program descriptor and an OPEN of its profile offered from 12 cycles apart one way to 20 cycles apart the other, one pair at each offset, with backpressure on the program output streams. At every offset exactly one of the two must win: an accepted OPEN with a DESC_ERROR completion and no read, request or plane for the descriptor, or an OPEN refused with ``ErrProfileBusy`` and an OK program. The completion is held until the model has been told the winner. The sweep must see both outcomes
   * - ``stripe_one``, ``stripe_wide``, ``stripe_two_fail``, ``stripe_own_die``, ``stripe_member_rec``, ``stripe_queue``, ``stripe_reload``, ``stripe_reset``, ``stripe_mix``, ``stripe_member_crc``, ``stripe_fairness``
     - Stripe rebuild (``dv/top/tb_stripe_tests.svh``): odd and even widths, 31 and 32 members taking turns through the member contexts, a second failing member, the job's own read failing at the flash, a member that needs recovery, stripe jobs queued, a reload refused while stopped members hold the profile, reset while members read, stripes in random traffic, a member payload whose CRC fails, and ``RECOVERY_PER_DIE`` = 1 with a member on a full die
   * - ``stripe_stop_slot``
     - Members stopped while they wait for a staging slot. ``SLOT_RESERVE`` leaves three unreserved slots and no member reserve, and two held plain reads take two of them, so the members of a stripe of ``MEMBER_CTX`` + 1 read one at a time. The first member read is held until every member has made its tracker lookup (seen in ``STAT_TRACKER_HITS`` and ``STAT_TRACKER_MISSES``) and then ends with an error beat, which fails the stripe. The job completes UNCORRECTABLE with its own read only, at most one other member reads, ``SLOT_STATUS`` and ``STATUS`` show only the plain reads still held, and a second stripe then reads every member on every member context and completes OK
   * - ``stripe_late_place``
     - ``RECOVERY_PER_DIE`` = 1 while a job holds the place of its die with its soft read held. Two later jobs of the die, started with ``READ_BUDGET`` = 1, fail their first decodes (seen in ``STAT_HARD_ITER``) and must still wait, one plain and one that names a stripe. Once the first job ends UNCORRECTABLE at the soft decode, the plain job completes UNCORRECTABLE after it with one read and the stripe job is rebuilt
   * - ``stripe_verdicts``
     - Eight rounds of stripes of 32, 31, 32 and 16 members (32 stripe jobs), with up to 2 x ``MEMBER_CTX`` host jobs kept in flight until every stripe job has completed, a shorter channel latency and write responses delayed by 1 to 60 cycles, so that the verdicts of written and member payloads meet at the post-decode check. Every job must complete OK. A monitor in ``dv/top/tb_top.sv`` watches the verdict merge inside ``ks_postdec`` in every test and fails when the verdicts taken at two meetings in a row are of the same kind, because the specification makes them alternate. The test prints the number of meetings
   * - ``stripe_stop_decode``
     - Members stopped by stripe rebuild while their decodes run and must fail. Two stripe jobs, whose own reads end in an error beat, each have one member on a held die that reads an erased page. Once the other members have ended their reads with uncorrectable planes, the held read is let go, the ERASED member fails the stripe, and the others are stopped in mid-decode. In the first stripe (width 4, ``READ_BUDGET`` = 4) two members decode hard reads, and in the second (width 3) one member decodes its soft read, sent there by ``READ_BUDGET`` = 2, ``RETRY_COUNT`` = 0 and ``VALLEY_MAX`` = 0. ``HARD_CTRL`` and ``SOFT_CTRL`` raise both iteration limits to 255 so that every stop arrives before the decode ends. The completion port is held while each stripe fails and is ready 30 % of the time otherwise. Each job must complete UNCORRECTABLE at step stripe with its own read only, zero iterations, corrected bits and syndrome weight and the offsets of its read, and ``STAT_CPL`` must count it only at the handshake. Each stopped member must send one UNCORRECTABLE finish on ``mfin`` and make no read or tracker lookup after its decode. ``STAT_READS``, ``STAT_SOFT_READS`` and the tracker lookups must rise by exactly the reads and lookups made before the stops, and ``STAT_HARD_ITER``, ``STAT_HARD_CORR``, ``STAT_SOFT_ITER`` and ``STAT_SOFT_CORR`` by the reference model's decodes of those reads. A monitor in ``dv/top/tb_top.sv`` counts the failed decodes that recovery takes for a stopped member context, and the test requires one for each stopped member
   * - ``stripe_stop_seq``
     - Member contexts stopped at their slot grants after reading for earlier members, then reused. Two rounds run with ``READ_BUDGET`` = 1 and a channel latency of 10 to 600 cycles. In each, a stripe of width 32 from die 0 whose own read does not decode has one member, drawn from 1 to 3, whose page never decodes. That member's read is held until 2 x ``MEMBER_CTX`` members have read, so that the other member contexts are on their second or later members when it ends UNCORRECTABLE and the stripe stops them. The first round keeps the reset value of ``SLOT_RESERVE``, so whether a member waits for its grant at the stop depends on the timing of the seed. In the second, ``SLOT_RESERVE`` leaves three unreserved slots and no member reserve, and a held plain read takes one of them. Before the unreadable member's read is let go, every new read is held until one member read holds the last free slot and the other ``MEMBER_CTX`` - 2 members have made their tracker lookup and no read, counted from ``STAT_TRACKER_HITS`` and ``STAT_TRACKER_MISSES``. Only the slot that the unreadable member frees can then be granted before the stop, so at least ``MEMBER_CTX`` - 3 members wait for their grants when the stop comes. The failed job must complete UNCORRECTABLE at step stripe with its own read only, and a clean stripe of width 32 on the same dies must then read every member on every member context and complete OK. The channel model's sequence number check catches a number that a stopped context used up without a read. It runs on seed 177, and as ``stripe_stop_seq_2`` on seed 277
   * - ``health_regs``
     - ``CAP2.HEALTH``, reset values and read-back of every health register with two patterns, a clear that reads back as 0 with ``ENABLE`` written and ``SWEEP`` set, writes of ``HEALTH_STATUS`` and of the four health counters refused with ``ErrApbReadOnly``, ``HEALTH_ERASE`` reading 0, ``WALK`` set after erases and ``STAT_ERASES`` counting them until ``STAT_CLEAR``. In the client build an erase of die 32 is refused with ``ErrApbValue``
   * - ``health_hot_set``
     - Eight blocks of one die whose keys fall in one set, read in turn 36 times each against a read-disturb threshold of 12. Fails unless entries are evicted, the floor rises and every block is requested
   * - ``health_held``
     - The refresh port held while 24 blocks in sets of their own raise a request each, so that 16 are queued and eight kept pending. Four blocks of one set are then kept pending and a fifth block of the set evicts one of them, which must be counted in ``STAT_REFRESH_LOST``. Once the port opens, every other request must arrive exactly once
   * - ``health_erase_tracker``
     - A die shifted by -20 steps recovers two wordline groups and page types of a block, and one group of the neighbouring block, at the retry entry of -20, and a later read of the key hits at those offsets. After ``HEALTH_ERASE`` and ``WALK`` reading 0, with the die clean again, a read of each key of the block must use the descriptor's offsets (all 0), the first completing at the first read, and the block's next RETENTION request, at a threshold of 0, must carry a score with no offset term. The neighbour must still hit
   * - ``health_erase_disabled``
     - A block read up to a threshold of 6, then erased while ``ENABLE`` is clear, and read up to the threshold again after ``ENABLE`` is set. Fails unless a second READ_DISTURB request comes
   * - ``health_split``
     - ``TRACKER_SPLIT.WL_BITS`` written from 10 to 11 between six reads of each of two blocks that W = 11 merges, against a threshold of 10. No request may come until a clear, after which the same reads raise one request for the merged block
   * - ``health_same_block``
     - 64 reads of one block at a fixed channel latency and no backpressure, first with the monitor disabled and then enabled with a threshold of 40. The span of the 64 flash request handshakes with the monitor enabled may exceed the span without it by at most 5 % plus 8 cycles, and the block must raise exactly one request
   * - ``health_stripe``
     - A stripe of 32 members whose job's own read and member 0 fail, with a retention threshold of 200 that every uncorrectable decode reaches. RETENTION requests may name only the job's die and member 0's die, no member event may come after the job's completion, no member whose read ended after that completion may have an event, and the failing member's own decode must make one
   * - ``health_refresh_bp``
     - Four rounds of reads with the refresh port ready 30 %, 3 %, 20 % and 3 % of cycles, and held in the second round for at least 5,000 cycles and until a request is kept pending (40,000 cycles at most). Eight dies read 20 blocks three times a round against a threshold of 6, and four dies shifted by -20 steps recover 20 other blocks at the retry entry of -20, which scores above the retention threshold of 100 with step weights 0x28500C02 and 0xF0A07044 and term weights 0xC803112A. Fails unless both reasons are sent, requests are stalled, and some are kept pending and sent by the walk
   * - ``health_reset``
     - Two rounds of a reset with requests queued at a stalled refresh port and reads in flight, a ``HEALTH_STATUS`` read presented in the first cycle after the reset (it must read 0x1), the health registers and counters back at their reset values, and ten READ_DISTURB requests of traffic after the sweep
   * - ``health_clear``
     - A clear with 16 requests queued at a held port, pending requests and reads going on. ``SWEEP`` must read 1 and ``FLOOR`` 0 after the clear. Fails unless pending requests are counted lost and events are dropped during the sweep
   * - ``health_meet``
     - Eight erases back to back, four times, while 60 reads of the same three blocks stream, which must take an erase while a read event waits at least once. An erase written right after a clear, while the sweep and the walk both run, and ten erases back to back, of which the first must take exactly two wait states and a later one must wait for room in the tracker's queue
   * - ``health_disturb``
     - Reads of one block of a clean die with the monitor enabled and a read-disturb threshold of 8, checked at the ports alone so that the test also runs on the gate netlist. Seven reads queued together must make seven senses and no request. Single reads then follow until the senses reach 8, and exactly one request must arrive after the sense that reached the threshold, with the block's die and block, page type 1, READ_DISTURB, a count equal to the block's senses and a score of 0. Four more reads must raise no other request, and ``STAT_REFRESH_RD`` and ``STAT_REFRESH_RET`` must read 1 and 0
   * - ``throughput_health``
     - Enterprise build only: ``throughput`` with the monitor enabled from the end of its sweep, a read-disturb threshold of 4 and a retention threshold of 40, and the refresh port held low until the rate has been measured. It must reach 9 GB/s, and every request raised must then arrive once or be counted lost. It runs on seed 132, and as ``throughput_health_2`` to ``throughput_health_5`` on seeds 131, 232, 332 and 432 (`Read rate by seed`_)
   * - ``throughput_adapt``
     - Enterprise build only: ``throughput`` on seed 133 with the LLR adaptation unit enabled for all 16 profiles from the end of its sweep, at ``ADAPT_WINDOW`` 22 so that no update changes a set during the run. It must reach 9 GB/s like ``throughput``, make no update, and end with the adaptation statistics and status equal to the model's
   * - ``adapt_basic``
     - Seven-strobe frames of one key (profile 1, page type 1, bucket 0) run one at a time, with ``ADAPT_WINDOW`` 12, ``ADAPT_MIN`` 32 and ``ADAPT_GAIN`` 0x2A, until two updates. Every one of the 2,048 bins, the adapted set and the sets of the three-strobe key, of page type 0 and of profile 0 (outside the mask) are read back and must equal the model, the adapted set must differ from the loaded one, and ``ADAPT_STATUS.LAST_KEY`` and the three adaptation counters must match
   * - ``adapt_converge``
     - Soft frames of the Z = 128 profile ``cli_z128`` on the lower page of two TLC dies at a raw BER of 0.0150, the middle BER of the accuracy run, read with seven strobes 4 DAC steps apart at the centred levels. The LLR set starts at magnitudes 1 (1, 1, 1, 1, -1, -1, -1, -1). Twelve frames are decoded with the unit disabled. Frames then run one at a time with the unit enabled (window 2^12, minimum count 16, gain 0x14, counts halved) until four updates are made, the unit is disabled, and twelve more frames of the same kind are decoded. The adapted set read through ``LLR_DATA`` and the key's bins read through ``ADAPT_BIN_DATA`` must match the adaptation model, and ``STAT_ADAPT_FRAMES`` and ``STAT_ADAPT_DROPPED`` must count the learning frames that completed OK and those that did not. The test prints the frame errors of both batches and the adapted set beside the set that the rule of ``dv/accuracy/llr_table.py`` gives for the soft indices of all of the test's frames. It fails unless the errors fall and each adapted value has the sign of the generated one and lies within 3 of it. The enterprise profile ``ent_z256`` is not used, because with magnitudes 1 the soft decoder sees only the hard decision, and at this BER its rate of 0.92 is above the capacity of that channel: ``dv/accuracy/float_model.py --fixed`` fails all 40 frames that ``tb_frame_dump`` reads at this BER on seed 201 with that set, so the unit would never count one. On ``cli_z128`` it fails 33 of 40
   * - ``adapt_clip``
     - ``ADAPT_GAIN`` 0xFF and ``ADAPT_MIN`` 1 drive a seven-strobe key and then a three-strobe key to both limits. Each adapted set must hold +15 and -15 and equal the model, no entry may read -16, and entries 4 to 7 of the three-strobe set keep the values written before the update
   * - ``adapt_stripe``
     - The unit enabled with profiles 0 and 1 in the mask and a window that no key reaches, so that the bins hold plain sums. Stripe members on dies at a raw BER of 0.010 with ``READ_BUDGET`` = 2 and ``HARD_CTRL`` = 0, so that every member decodes its soft read. A stripe of width 5 with a second failing member must end UNCORRECTABLE and one of width 6 OK, and at least four member frames must converge. Eight soft host jobs then must all complete, at least six of them OK by soft decode. ``STAT_ADAPT_FRAMES`` must count exactly the host frames that completed OK by soft decode, ``STAT_ADAPT_DROPPED`` the other host frames (the stripe jobs' own reads among them) and ``STAT_ADAPT_UPDATES`` none. All 2,048 bins are read: the host jobs' key must hold the counts of their soft indices and payloads, worked out from the model's reads, and every other key must read zero
   * - ``adapt_drop``
     - Write responses held while four counted frames write their payloads, so that ``ADAPT_STATUS.QUEUE`` reads 4, and a fifth converged frame whose payload must wait for the credit. A clear must let the fifth payload go, ``STAT_ADAPT_DROPPED`` must read 5 and no frame may be added once the responses are released. Then two frames are added, three more wait under held responses and a disable drops them with the bins kept. Last come a frame that converges to a wrong codeword, a frame whose first write response is SLVERR and a frame that does not converge, each dropped once, and three frames that must be added with their own verdicts
   * - ``adapt_groups``
     - Profile 1 in media group 1 on a TLC die and profile 2 in group 2 on a QLC die, at the same page type and bucket, alternate until both keys have been updated. Only those two keys may be updated, their bins and both sets must equal the model, and profile 0 (group 0) keeps its loaded set
   * - ``adapt_mask``
     - Profiles 1 and 14 in the mask. The frame that starts an update writes its payload under held write responses, which are then released, and once ``ADAPT_STATUS.UPDATE`` reads 1 mask bit 14 is cleared and profile 14's set is written through ``LLR_DATA``. Profile 14, the last set write of the group, must read the software values, after that update and after a second one
   * - ``adapt_race``
     - 80 soft jobs of two keys on two dies, 0 to 1,500 cycles apart, with a channel latency of 100 to 1,200 cycles and ``ADAPT_WINDOW`` 12, so that soft reads fall inside update windows. Each completion is checked with either set allowed in the window, and the bins and sets must equal the model at the end. Fails unless there are four updates and three soft reads inside a window
   * - ``adapt_reset``
     - A reset while an update runs (``UPDATE`` read as 1), with an ``ADAPT_STATUS`` read (it must read 0x1) and an ``ADAPT_BIN_DATA`` read (it must read 0, and not before the sweep has ended) presented in the first cycle after it. Every adaptation register, counter and bin must then be at its reset value and the LLR table cleared, and adaptation after the reset runs to an update checked against the model
   * - ``adapt_client``
     - Client build only: Z = 32 frames on the 32 soft lanes, run one at a time with a window of 2^12, first with seven strobes until one update of the seven-strobe key, then with three strobes until one update of the three-strobe key. Before each frame the key's bins are read, and the set of each update must equal the update rule applied to those bins plus the frame's counts, for the entries whose count reaches the minimum, with the loaded value kept elsewhere. Indices 4 to 7 of the three-strobe set keep their loaded values, the seven-strobe set is not changed by the three-strobe update, and the model must allow exactly one value for every entry read
   * - ``adapt_random``
     - Five rounds of 30 soft jobs of profiles 1 and 2 (both ``z32``, media group 0, mask bits 1 and 2) on two dies and page types 0 and 1, 300 to 4,000 cycles apart, with a channel latency of 500 to 2,000 cycles. Every 500 to 4,000 cycles comes a random action: a clear, a disable (followed by an enable at the next action), a ``DECAY`` change, ``ADAPT_WINDOW`` 12 or 13, ``ADAPT_GAIN`` 4 to 255, ``ADAPT_MIN`` 0 to 400, an ``ADAPT_MASK`` value over bits 1 and 2, or a read of bins, an LLR set or ``ADAPT_STATUS`` that the model checks wherever the ports decide the value. A write waits, for at most 40,000 cycles after which it is skipped and counted, for a cycle at which the ports decide its outcome (`LLR adaptation at the top level`_): every ended read known to be dispatched and no verdict near, and for a clear also no soft read open and no update running, for ``DECAY`` or a mask bit no update of the group running. Flash data and write responses pause for the few cycles of the write. After each round, with the block quiet, all 2,048 bins, the four adapted sets, the counters and ``ADAPT_STATUS`` must equal the model. Fails unless there are four updates, 20 frames added and one dropped, a soft read inside an update window, and clears, disables, mask, ``DECAY``, window and gain writes made while frames were open
   * - ``adapt_reset_traffic``
     - Two resets in mid-traffic from random initial state, with soft jobs 100 to 900 cycles apart (100 to 1,500 before the second reset) on two dies and page types 0 and 1, counting on and ``ADAPT_WINDOW`` 12. The first comes while ``ADAPT_STATUS.UPDATE`` reads 1 (the update writes the 16 profiles of group 0), the second while the sweep of a clear runs, with at least two soft frames open at the first and one at the second. An ``ADAPT_STATUS`` read (it must read 0x1) and an ``ADAPT_BIN_DATA`` read (it must read 0, and not before the sweep has ended) are presented in the first cycle after each reset, and every adaptation register, counter and bin must then be at its reset value. After each reset the profiles are loaded again and frames run one at a time until an update, and the adapted set must equal the update rule applied to the bins read before the updating frame plus that frame's counts
   * - ``adapt_window_edges``
     - ``ADAPT_WINDOW`` values 0, 11, 23 and 31 must be refused with PSLVERR and ``ErrApbValue`` and leave the register unchanged, a write of 22 with reserved bits set must read 22, and ``ADAPT_MIN`` written with all ones must read 0xFFFFF. Frames of ``dense_z32`` (256 payload bits each) then run one at a time at window 12: after 15 the key holds 3,840 bits and no update may have come, and the 16th, at exactly 2^12, must update to the set that the update rule gives from the bins. At window 22 the key grows past 2^13 with no update, and lowered to 12 it must update at the next add. After a clear, at a raw BER of 0.002, an update at minimum count 0 must write every index, and one at the largest minimum 0xFFFFF must keep the whole set while still being counted and decaying the key. The key's bins, the counters and ``ADAPT_STATUS`` must equal the model. A key is not filled to 2^22, which takes 16,384 of these frames. No index holds zero bits at the update at minimum count 0, because a raw BER low enough to leave a middle index empty lets the hard decode succeed, so the difference between minimum counts 0 and 1 is not shown

Stripe rebuild in the model
---------------------------

A job that names a stripe and fails every step, or meets a flash error or a
timeout, is handed to the stripe model that the stripe tests install. It follows
every read of a member context and decides the outcome of the rebuild, and the
scoreboard builds the completion from it (step stripe, the job's own reads and
the offsets of its last read, zero iterations, corrected bits and syndrome
weight). Without that model a member read or a rebuilt job fails the test.
Member read errors may be logged or not, because a member stopped after a
failure may have its outstanding read end after the stop.

Media health at the top level
-----------------------------

The health model (``dv/tb/ks_tb_health.sv``) sits beside the scoreboard in
``tb_top`` and follows the monitor from the ports alone. It takes a sense event
at every flash request handshake, a decode event at every completion handshake
with status OK, UNCORRECTABLE or WRITE_ERROR (with the die, row and page type of
the job's descriptor), and an erase event in the cycle before ``pready_o`` of
every accepted ``HEALTH_ERASE`` write. It arbitrates them as the specification
states, drops those taken while disabled, in a clear pulse or during a sweep,
and applies each in cycle c + 8 of its take. The table, floors, requested bits,
pending requests, the refresh queue of 16 and the copy of W follow the register
writes that it sees on APB. Member decode events are not visible at the ports,
so the model takes them from ``u_dut.u_ldpc.health_mdec_valid``,
``health_mdec_ready`` and ``health_mdec``. The netlist does not keep these
wires, so in a ``KS_GATE`` build ``health_stripe`` fails at once. The gate-level
check runs ``health_disturb``, which needs no member event.

Every request at the refresh port is checked in every test, health or not. A
request queued directly must match the model's next one exactly and come no
earlier than the cycle after it was queued. A request sent by the walk may
come in any order, with the reason and page type of the pending request, a
score of 0 and a count between its count when it was raised and its current
count. Any other request fails the test. While requests could be queued by the
walk, the model cannot tell whether a new raise finds the queue full, and it
then accepts the request either way. A victim choice that depends on whether
the walk already took a pending request fails the test, because the ports do
not show it. At the end of each health test the port is opened, every
predicted request must arrive within 100,000 cycles, and ``STAT_REFRESH_RD``, ``STAT_REFRESH_RET``, ``STAT_REFRESH_LOST``,
``STAT_ERASES`` and ``HEALTH_STATUS.FLOOR`` must equal the model's counts. The
model also counts the senses of each block since its erase, the last clear or
reset, and fails when a stored count falls below them or when they reach the
read-disturb threshold before the block has raised a request.

The refresh sink is ready by default. A test can hold it low or stall it at a
chosen rate, drawn from a private stream, so that the other timing draws of
every test stay where they were. The health tests start the monitor only after
``HEALTH_STATUS.SWEEP`` reads 0, because the specification gives the end of the
sweep after reset only to within a few cycles, and the model fails an enabled
event within four cycles of its estimate.

LLR adaptation at the top level
-------------------------------

The adaptation model (``dv/tb/ks_tb_adapt.sv``) sits beside the scoreboard in
``tb_top`` and follows the unit from the ports alone, with ``ks_ref_adapt`` as
its engine. A soft read request of a host context opens a frame, whose planes
on the flash data stream give each bit's soft index. The frame takes the
settings (``ENABLE``, the profile's mask bit and group, ``SWEEP``) at the end
of its read, and a change of them before the frame is surely dispatched fails
the test. The frame is surely dispatched 300 cycles after its read ended once
every earlier soft frame has left the decoder. The first payload burst
written to the job's destination after the read ended starts the payload,
unless a stripe member of the job's row has read since, in which case the
payload is a rebuilt one. At the last write response the decoded bits are read
from buffer memory, the CRC is checked and the frame's verdict is taken, and a
passed frame is added and may start an update. A job that completes without a
payload after its soft read did not converge.

Every adapted set is also written into the scoreboard's LLR table. It is an
option for any soft frame whose read ended before it surely landed, which is
800 cycles after the completion of the job whose frame started the update, so
a frame in the window may have decoded with either set. The model fails the
test when a clear, a disable or a setting that an update takes could meet a
frame's verdict, and it accepts either value of a profile whose mask bit is
cleared while an update may still write it, until software writes the entry.
Every ``ADAPT_BIN_DATA`` and ``LLR_DATA`` read outside an update window, in
any test, is checked against the model, and ``ADAPT_STATUS.SWEEP`` against
the sweeps after reset and after each clear. The AXI memory model can hold
every write response (``hold_b``), which keeps frames waiting for their
verdicts.

The ports do not show when a frame is dispatched to the soft decoder. The
payload order at the AXI master gives the order of the converged frames, but
a frame's dispatch can fall anywhere between the end of its read and the first
burst of its payload (or its job's completion when it did not converge), and
the specification bounds neither the delay from the read end to the dispatch
nor the time a frame waits behind an earlier one. So whether a frame is
counted, and under which group, is undecided at the ports when ``ENABLE``,
``CLEAR``, the profile's mask bit or its group is written, or a sweep ends, in
that span. The verdict falls between the last write response of the payload
and the job's completion, so a clear, a disable or a write of ``ENABLE``,
``ADAPT_WINDOW``, ``ADAPT_GAIN``, ``ADAPT_MIN`` or ``ADAPT_GROUPS`` in that span
is undecided too, and a ``DECAY`` write is undecided while an update may still
decay its key. The 300 cycles above are a margin of the testbench, not a figure
of the specification. The model fails the test in every one of these cases, and
it answers whether a write now has one outcome (``dispatch_decided``,
``verdicts_decided``, ``update_open`` and ``read_open``), which
``adapt_random`` uses to time its writes.

Statistics saturation
---------------------

A counter would need 2^32 events to saturate, which no top-level simulation
reaches. The register testbench (``dv/regs``) drives the corrected-bit sums to
saturation with a directed run of large increments, and presets the other
counters just below their largest value by writing their flops from the
testbench, which leaves the design unchanged. It also checks that a
``STAT_CLEAR`` wins over an increment in the same cycle.

Read rate by seed
-----------------

The throughput tests run on five seeds each, because the share of frames that
fail their first decode, and with it the decoder time that a completion takes,
changes from seed to seed. The rates below were measured with ``dv/top/run.sh
BUILD ent`` on the tests named, before (RTL of cdc536a) and after (fbc3cfe)
the hard decoder began to end frames caught in a two-word cycle (see the
specification, Read throughput). Every test stays above its floor of 3.0
iterations per OK completion.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Iterations per OK completion
     - GB/s before
     - GB/s now
   * - ``throughput``
     - 131
     - 3.10
     - 9.147
     - 10.177
   * - ``throughput_2``
     - 132
     - 3.10
     - 8.676
     - 9.961
   * - ``throughput_3``
     - 231
     - 3.11
     - 8.479
     - 9.602
   * - ``throughput_4``
     - 331
     - 3.18
     - 9.407
     - 10.187
   * - ``throughput_5``
     - 431
     - 3.02
     - 8.858
     - 9.813
   * - ``throughput_health``
     - 132
     - 3.10
     - 8.596
     - 9.791
   * - ``throughput_health_2``
     - 131
     - 3.10
     - 9.162
     - 10.190
   * - ``throughput_health_3``
     - 232
     - 3.13
     - 8.705
     - 9.765
   * - ``throughput_health_4``
     - 332
     - 3.07
     - 9.693
     - 10.414
   * - ``throughput_health_5``
     - 432
     - 3.10
     - 8.828
     - 9.693

Unit testbenches
----------------

The hardest units have testbenches of their own, each with bus-functional
models of the unit's neighbours, random stalls on every port, reset in
mid-traffic and random initial state. Each run script takes a build folder and
optional test names.

The unit testbenches share their check counters, closing result line, cycle
watchdog, CRC and payload beat helpers (``dv/lib/ks_unit_tb_pkg.sv``) and their
reset driver (``dv/lib/ks_tb_reset.sv``), which the library testbenches use
too. The two stripe testbenches also share the source model of the stripe job
stream (``dv/lib/ks_tb_stream_source.sv``). The reset driver takes reset low
just after time zero, so every asynchronous reset sees an edge before the first
clock, and no testbench turns assertions off at reset. The unit run scripts
judge each test alike (``dv/lib/record.sh``): it passes only with exit code 0,
a closing line with no failed check and no assertion error in its log.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests
     - What they check
   * - ``dv/soft_dec`` (both builds)
     - ``profiles``, ``mixed``, ``xchk``, ``limits``, ``fail``, ``wrong``, ``strobes``, ``norm``, ``reload``, ``reset``, ``random``, ``credit``, ``held``, ``flush``, ``norm_low``, ``clip``, ``reopen``, ``single``, ``reopen_end``, ``order_copy``, and ``speed``, ``speed_random``, ``speed_ascending`` and ``speed_adverse`` on the enterprise build
     - Every result and payload against the bit-exact reference ``ks_ref_soft_pkg``, on every generated profile (Z = 256 with 580 circulants, Z = 32 and 48, a dense 12 x 152 profile, profiles whose consecutive rows share every column, client Z = 80, 96, 112 and 128, block rows of a single circulant), back-to-back frames of different profiles, a reload between frames, iteration limits 0, 1 and 255, frames that converge to a wrong codeword and frames that never converge. ``credit``, ``held`` and ``flush`` drive the three phase-one waits described under `Cover points`_ and check them from inside the decoder. ``norm_low`` runs 96 frames at N = 7 down to 2, the factors that no other test uses. These are the only factors at which the clip of ``|Q|`` at 63 can change a message, and even there it seldom changes a result, so a copy of the decoder that clips at 127 passes ``norm_low`` too. ``clip`` replays six frames (``soft_z32_clip.sfr``) that the generator picked because their results differ under the two clips. ``speed`` measures cycles per layered iteration and fails above 1,300. Because software may write the entries of a block row in any order, ``speed_random``, ``speed_ascending`` and ``speed_adverse`` take the same measure on three more Z = 256 profiles of 580 circulants from ``dv/gen/gen_order_cases.py``. ``soft_random_z256`` is a random 12 x 152 code with a dual-diagonal parity part and 140 payload columns of degree 4 (five of degree 3) on random block rows, each row in random order, and ``soft_ascending_z256`` is the same code with each row in ascending column order. ``soft_adverse_z256`` is ``ent_z256`` with each row opening on the columns it shares with the row processed before it, the column that row processed last first. Each test decodes its profile's three generated frames back to back with no backpressure: a read that never converges at its limit of 20, and a read of three and one of seven strobes that converge after 4 iterations, whose payloads must equal the written codeword. The reference's result for each frame must also match the generator's. A test named in ``dv/soft_dec/known_failing.txt`` (as ``TEST_ent`` or ``TEST_cli``) is reported apart. ``reopen`` pulses the invalidate of the profile whose circulant list is being fetched, in each cycle from the first cycle of the list request to past the last beat. The frame must decode with the list it fetched, and the next frame of the same number and generation, on another matrix, must fetch the list again. The two cycles between the dispatch handshake and the list request are left out, because the specification does not say whether they belong to the fetch. ``reopen_end`` puts the invalidate in the cycle after the last beat, while the reordered copy is still being written, in six rounds. ``single`` decodes ``soft_single_z64``, whose block rows 0, 3 and 5 hold a single circulant, with the generator's cross-check frames and random reads, between frames of ``z32``. In every test but those on the behavioural model, the testbench reads each list copy inside the decoder as it is written. It fails a copy when a block row does not start at its load-order address, is not in the processing order of the specification or holds a shift not split by m, and when the row start or degree table differs from the load order. ``order_copy`` fetches ``z32_n8``, ``soft_wide_z64``, ``soft_single_z64``, ``soft_dense_z32`` and a copy of ``soft_light_z128`` whose row 0 holds a single circulant, each behind another profile, and runs the ``reopen`` round on each. At full rate the invalidate is placed in every cycle of a copy of up to 80 cycles and of the first four and last 12 cycles of a longer one, and in six steps between, and at 70% ready in five steps over the copy. It fails unless two copies are checked in each round and an invalidate meets a copy after its last beat. Before reset every test compares the design's APP, message, channel value, soft index and normalization factor widths, its profile limits, channel scale and clip of ``|Q|`` with the specification's figures, which the reference holds as its own constants, and stops with a failure on a mismatch
   * - ``dv/hard_dec`` (256 and 128 lanes)
     - ``clean``, ``correct``, ``mixed``, ``fail``, ``wrong``, ``reload``, ``settings``, ``reset``, ``random``, ``sense``, ``throughput``, ``held``, ``tiny``, and the self-test of the reference ``ks_ref_code_pkg``
     - Every result and payload against the bit-exact reference, with a staging model of random read latency. ``mixed`` interleaves Z = 32 and 48 frames with the largest profile of the lane count, ``reload`` reloads profiles between and during frames (another matrix under the same number and generation, another geometry, the invalidate swept against a frame start), ``fail`` and ``wrong`` take frames that never converge and frames that converge to a wrong codeword, ``settings`` sweeps iteration limits and flip thresholds, ``reset`` resets mid-frame, and ``random`` runs under random stalls on every port. ``sense`` flips a channel bit behind the model's back and expects the checks to see it. ``held`` closes the result port, and in other rounds the payload port, queues ten converging frames and keeps the port closed until no frame has been dispatched for 3,000 cycles. It then expects nothing taken at the closed port, the port still offered, and all ten results and payloads after it opens. Two more rounds hold the result port on frames that never converge at an iteration limit of 2, which free their set at once, so a third frame finishes while two results wait at the port. ``tiny`` decodes errors on the zero codeword of profiles that the testbench builds, of one or two block rows and two to eight block columns with only the first and last column filled, next to frames of ``z32_n8`` and ``z32_n16``. ``throughput`` fails above 634 cycles a frame at 256 lanes and, at both widths, above two column map fetches for one profile. A frame that the decoder ends early in a two-word cycle (``cycle_stop_c``) is compared with the reference run to its limit, like every other result
   * - ``dv/staging``
     - ``hard``, ``soft``, ``conflict``, ``errors``, ``release``, ``pressure``, ``reset``, ``random``, ``rate``, ``bank_rate``, ``long_plane``, ``release_wait``, and a small pool
     - Strobe counts read back bit for bit after interleaved soft reads with planes of one to nine beats, both kinds of assembler stall reached, wrong-length planes and error beats in any strobe, releases racing read ends, the pool full again after every drain. ``rate`` measures the soft input rate alone and under decoder loads. ``bank_rate`` sends five soft reads in lockstep, one beat of each in turn, so that every strobe beat reads the banks of the write-backs ahead of it, with planes of one, two and three beats of seven strobes and one-beat planes of three strobes. Every write-back is held at most once and stops the beat at the head for at most the one cycle in which it lands, so the specification allows at most one such wait per beat. A read's next beat comes five beats later, after its own write-back has landed, so no beat waits on a pending row. Each shape therefore fails below 0.5 beats per offered cycle, and also on a cycle in which the channel offers no beat and on any read that is not compared in full. ``long_plane`` runs on both pool sizes and sends planes of 256, 257, 258, 400 and 700 beats, past the end of the 8-bit beat counter, in hard reads and in any strobe of soft reads whose planes are 1 to 152 beats long. Each such read must end with a wrong-length status only after its last beat and log its plane length error, while a clean read beside it is read back in full. ``release_wait`` runs on both pool sizes and fills the pool with held reads, so that slot requests wait. It then releases the contexts of two class heads, of a request between two others of its class, and of a head in the cycle in which one or two slots are freed. A withdrawn request must get no grant and no event, also in 2,000 idle cycles at the end with every slot free, the requests behind it must be granted in class order, and a later request of the same context must be granted and read back in full. A release in the cycle of a context's own request acts on the read before it, so that request must stand. It must be granted the one slot that the release frees, or wait on a full pool until a slot is freed
   * - ``dv/tracker``
     - ``basic``, ``lru``, ``same_set``, ``pipeline``, ``split``, ``enable``, ``clear``, ``backpressure``, ``reset``, ``init``, ``random``, ``credit_grant``, ``erase_basic``, ``erase_during_walk``, ``erase_multi``, ``erase_full``, ``erase_split``, ``erase_clear``, ``erase_reset``, ``erase_random``, ``erase_hazard``
     - Answers against a reference of each set with its own LRU order, back-to-back operations on one set, the row split, enable, the clear sweep with traffic during it. No answer may come sooner after its lookup than the specification's answer latency, and ``pipeline`` takes 200 lookups at one a cycle without backpressure and fails unless every answer comes with exactly that latency. ``credit_grant`` holds four answers with lookups still offered and checks that the grant is with the update port, so an update is taken in the first cycle it is offered. The erase port is quiet in these twelve tests. The reference also follows the erase queue and walk. Because the specification bounds neither the start of a walk nor the write of a visited set, it keeps for each notification the earliest walk that can serve it and the latest. The earliest starts in the cycle after the notification is taken, or when a walk that had surely started by then can have ended, and visits one set in each cycle without a transfer, up to two sets ahead. The latest starts 4 cycles after every walk before it has surely ended and writes each set 8 cycles after its visit. The reference keeps every content that a set can have between the two, drops those that disagree with an answer and fails an answer that none of them gives. ``walk_busy_o`` must be high from the cycle after a notification is taken until its earliest walk can have ended, and low once the latest has ended. ``erase_ready_o`` must be low while eight notifications wait for a walk and high while fewer than eight are held, so the queue may hold eight or nine counting those being walked (the RTL holds eight). ``erase_basic`` times a walk with idle ports and fails outside 1,024 to 1,035 cycles of ``walk_busy_o`` (1,026 measured), and checks a walk with ``TRACKER_CTRL.ENABLE`` clear. ``erase_during_walk`` looks the erased block up while the walk runs, and its updates of that block come in the first half of the walk, so each must be dropped. ``erase_multi`` queues four notifications behind a running walk and checks that their keys in the last sets survive it and that two walks serve all five. ``erase_full`` offers a transfer on both ports in every cycle, so the walk gets no cycle, and requires eight or nine notifications taken and ``erase_ready_o`` low for 200 cycles. ``erase_split`` changes ``TRACKER_SPLIT`` during the walk, and takes one notification under a ``GROUP_SHIFT`` other than that of the stored keys. ``erase_clear`` pulses a clear during a walk, with notifications queued, while the sweep takes notifications, and in the cycle in which one is taken, which may then be kept or discarded. ``erase_reset`` resets in the middle of a walk and offers an erase from inside the reset into the first cycle after it. ``erase_hazard`` aims every transfer at a set within two of the one that the walk is visiting. A test named in ``dv/tracker/known_failing.txt`` is reported apart, as in the top-level run script, and the list is empty
   * - ``dv/health`` (1,024 and 256 sets)
     - The tests of `Health monitor testbench`_
     - Every refresh request, the sweep, the lost count and the largest floor against the reference model ``ks_ref_health``, as described there
   * - ``dv/adapt`` (enterprise and client sizes)
     - The tests of `LLR adaptation testbench`_
     - Every output of ``ks_adapt`` in every cycle against the reference model ``ks_ref_adapt``, as described there
   * - ``dv/stripe`` (both sizes)
     - ``widths``, ``wide``, ``crc_retry``, ``two_fail``, ``queued``, ``rebuild_crc``, ``file``, ``reset_mid``, ``random``, ``backpressure``, and the member path through the intake and the post-decode check
     - Rebuilt payloads against a model of the rebuild rule and against the job's own payload, odd and even widths, members in turns, a failed member payload leaving no trace, aborts and the drain before the next stripe
   * - ``dv/profile`` (four map ports at 256 lanes, two at 128)
     - ``list``, ``share``, ``llr``, ``reset``, ``map``, ``map_ports``, ``enc_rules``, ``enc_shapes``, ``enc_life``, ``enc_acquire``, ``enc_race``, ``stray_entry``, ``llr_write``, ``llr_race``
     - Circulant list beats, column map beats and LLR sets against the loaded entries, a dense profile, fetches during loads and aborts. ``map`` holds the map port for 1 and 12 cycles after each request, so that beats arrive while the port holds its output, and checks that a held beat stays unchanged. ``map_ports`` keeps every map port requesting and fails when a fetch starts while another runs or a port waits for more than one grant of each other port. A model of the load window and of both acquire clients follows the unit edge by edge: every window answer, error log entry, acquire answer and use count is checked against it, and its encodable bit comes from the whole entry list at COMMIT. ``enc_rules`` breaks each rule of the parity structure on its own (``mb`` of 1 and 2, the third circulant of column ``kb`` missing or doubled, row 0 or the last row missing, shifts a that differ, the odd shift in row 0 or the last row, a second circulant in row 0 or the last row of column ``kb``, which the load refuses, a dual-diagonal circulant shifted, moved or missing, an extra circulant in the first, a random and the last dual-diagonal column). ``enc_shapes`` commits encodable profiles with ``mb`` = 3, r = 1 and r = ``mb`` - 2, Z = 32 and Z = 256 (refused at 128 lanes), ``kb`` = 140 of payload degree 4, a dense payload and random shapes, and fetches their maps and lists. ``enc_life`` follows the bit across OPEN, COMMIT, ABORT, refused OPEN and COMMIT, a failed load and reset in mid-load, with acquires in the first cycle after reset. ``enc_acquire`` runs random acquires and releases of both clients with reloads and reads of ``PROF_VALID`` and ``PROF_ENCODABLE``, requires cycles with both acquires and with both releases on one profile, holds 264 read and 64 program uses of one profile, and checks every count back at zero. ``enc_race`` presents acquires from three cycles before to three after an OPEN and from two before to two after a COMMIT, and checks both acquire ports held off while a command is served. ``stray_entry`` writes ``PROF_ENTRY`` with no load open after reset, after a COMMIT, after the ABORT of a failed load, after an OPEN refused as busy and in the first cycle after a reset that cut a failed load short. Each entry must be refused with its ``ErrProfileState`` entry, and ``PROF_STATUS`` must keep the last load's profile and count with the open and failed bits clear. The next load must then count its own entries from zero and commit. ``llr_write`` drives the adaptation unit's set write port with entry masks, beside ``LLR_DATA`` accesses and the soft decoder's set reads. ``llr_race`` brings an ``LLR_DATA`` write and a set write of one entry to the table from two cycles before to three after each other: the later one must stand, and in the same cycle the register write goes first. It also writes an entry outside the set write's mask and a profile whose mask bit is clear
   * - ``dv/regs``
     - Header check and register testbench on both builds
     - The C header against the RTL's addresses and enum values, and the program path's registers, fields and codes against the specification's figures. Every register's reset value, read-back and refusals, writes to ``PROF_STATUS``, ``PROF_VALID`` and ``PROF_ENCODABLE`` refused, ``PROF_ENCODABLE`` of an encodable and a non-encodable load through the register file, unmapped addresses around the new registers (0x058, 0x05C, 0x36C, 0x372, 0x37C, 0x380). The statistics counters, ``STAT_PROG_CPL`` included, per event, at random, to saturation and across ``STAT_CLEAR``. The error log takes all eight sources in one cycle in order, the encoder sixth and the register file's own entry last, and keeps only the first three when it has room for three
   * - ``dv/recovery``
     - Read timeout sweep ``basic`` and ``reset`` (6 contexts), finish queue ``both``, ``random`` and ``reset``, and sequencer ``stop``, ``random``, ``timeout`` and ``reset``, each at the sizes of both builds
     - Expiries against the read-timeout window. Every host and member finish of ``ks_recovery_out`` leaves once, in order, on its own port and after its tracker update, with an accept report for each, host reports first. The sequencer tests drive ``ks_recovery`` whole between models of the tracker, staging, the channel, the decoders and the intake, with random backpressure. Every flash request must carry the sequence number after the last one of its context since reset and the number of its grant, and every job must finish once with the count of its issued reads and be released. ``stop`` stops a member context while its tracker answer is held, one to three times between its slot request and its grant, and while its granted read waits to issue, and runs a clean job after each stop. ``random`` and ``reset`` mix host and member jobs with decode failures, flash errors, erased pages and stops, and ``reset`` resets in mid-traffic four times. ``timeout`` lets 8% of the reads outlive the read timeout, so that they drain. Each test fails when the event it is meant to reach does not occur
   * - ``dv/enc`` (both sizes)
     - ``ref_enc``, then ``random``, ``read_errors``, ``backpressure``, ``desc_error``, ``reset``, ``boundary``, ``reload``, ``mixed``, ``stream``, ``slow_ports``, ``enable``, and ``throughput`` and ``throughput2`` on the enterprise size
     - ``ref_enc`` encodes the data part of every generated codeword of the encodable profiles again with the reference encoder, bit for bit, and checks the parity structure of each profile against the generator's table. The tests drive ``ks_enc`` alone between models of the profile unit (acquire answer one cycle after the handshake, release, column map beats with stalls, invalidate pulses), an AXI read slave with R latency up to 200 cycles and SLVERR or DECERR on chosen or random beats, and sinks with random backpressure. Every plane is checked bit for bit against the reference encoder and for H x = 0, with its request fields, the request after the codeword's last R beat and no later than the first plane beat, and requests, planes and completions in descriptor order. Completions carry the expected status and CRC, error log entries their cause or first ``rresp``, and a DESC_ERROR or READ_ERROR job sends neither request nor beat. Each AR burst has the fixed fields, at most 16 beats and no 4 KiB crossing, and the bursts cover exactly the data part. Every profile use is acquired once and released once after the job's last beat, and no acquire is made for causes 2 and 3. ``boundary`` runs data parts that end on a beat boundary, are empty or put the CRC across a beat, each followed by more jobs and an OPEN of its profile. ``reload`` reloads a profile between jobs, twice with the generation back at its old value, and ``random`` reloads idle profiles while jobs run. ``stream`` runs every port at full rate with a read latency of 1 to 4 cycles, and ``slow_ports`` stalls the profile unit's ports and both read channels against fast sinks. ``enable`` checks that no descriptor is taken while ``enable_i`` is low, except in its first low cycle, in which a ready registered from it may still be high, as in the read path's intake, and that jobs in flight still finish. ``reset`` resets the unit 12 times while it reads, sends or holds completions, and offers a descriptor from the last reset cycle on. ``throughput`` and ``throughput2`` send 24 codewords of a Z = 256, ``kb`` = 140 profile, or of two such profiles in turn, at a read latency of 200 cycles without backpressure, and fail above 211 cycles per codeword after the first four. The testbench counts five events at the ports and fails the test meant to reach each when it does not: a column that straddles two beats and a payload column of degree above 4 (``random``), a codeword dropped on a read error (``read_errors``), a codeword fully read while the one before is still being sent, which holds both slots, and a request held by backpressure (``backpressure``). A test named in ``dv/enc/known_failing.txt`` is reported apart

Health monitor testbench
------------------------

``dv/health`` drives ``ks_health`` alone, built with 1,024 sets (enterprise)
and with 256 sets (client). ``dv/health/run.sh BUILD_DIR [TEST...]`` builds
both and runs every test on each with the seed of its place in the test list,
so a run of a few tests uses the seeds of the full run. It writes
``TEST_ent.dat`` and ``TEST_cli.dat`` to the ``cov`` folder. The four source
models push only in a cycle in which their ready is high, as the read path
and the register file do. The refresh sink stalls at random or is held low
for a whole phase.

In every cycle the testbench hands the settings, ``wl_bits_i``, the pushes,
the clear pulse and the refresh handshake to the reference model
``ks_ref_health`` (``dv/ref/ks_ref_health_pkg.sv``). It holds the event FIFOs,
the arbiter, the drop rules, the copy of W, the score, the table with its
floors, the refresh queue with its timing, the pending requests and the sweep
as `Media health monitor` in the specification states them, and the checks
below are made against it.

- Every refresh request at its handshake. A request queued directly must
  match the model exactly, in queue order and no earlier than the cycle after
  it was queued. A request sent by the walk may come in any order, with the
  reason and page type of the request kept pending, a score of 0, and a count
  between the entry's count in the first cycle in which the queue had room
  and its count at the handshake.
- ``status_o.sweep_busy`` in every cycle, reset included. After reset it must
  read 1 in exactly ``HEALTH_SETS`` + 8 cycles from the first cycle in which
  ``rst_ni`` is high.
- The sum of ``lost_o`` and ``status_o.floor_max`` once no event has been
  taken for 16 cycles and no sweep runs, because the specification gives no
  cycle for either. A loss counted in the last 15 cycles before a reset, or
  at a clear whose sweep a reset cuts short, may go unreported, and a loss
  that an event taken before a reset would have caused after it may be
  reported or not.
- Every ready is low in reset and falls only in the cycle after a push. Each
  is high in the second cycle out of reset unless it took a push in the
  first, because the FIFOs are empty and the table keeps up.
  ``refresh_valid_o`` is low in reset, and ``refresh_o`` holds while it waits.
  No control output is unknown out of reset.
- At the end of a test, every raised request has been sent or counted lost,
  and every stored count, and every floor of a set for a block outside the
  table, is at least the block's senses since its last erase, clear or reset.

The ports do not show when the walk takes a pending request. The model keeps
such a request in its entry until it is seen at the port, and it counts every
decision that would have gone the other way had the walk already taken it (a
victim in a set that holds one, or a queue place while the queue could be
full of them). A test fails when that count is not zero. The random tests keep
it at zero, because the testbench holds the refresh port while a request could
be kept pending with events still on their way, and sends no new event until
every pending request has arrived or been settled. A request that the walk may
have queued before its entry left the table is settled when a request queued
directly after that has left the queue, or when it has not come after twice
the sweep time and 200 cycles. It is then counted lost, unless an erase
removed its entry. In ``walk_traffic`` the walk runs
beside traffic that stays out of the sets holding pending requests.

The model applies each event whole in cycle c + 8, its queue decision
included, with the settings and the copy of W of the cycle c in which it was
taken. A clear is applied eight cycles after its pulse in the same way. An
event taken in the seven cycles after a raise therefore sees the raising
entry as pending when the queue decision kept its request pending.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``basic``
     - Three requests with fields worked out by hand: a READ_DISTURB at 21 strobes against a threshold of 20, a RETENTION of score 191 (step weight 128, 100 corrected bits, 20 iterations, largest negative offset 7) and a member's UNCORRECTABLE of score 255. Later senses of a requested block raise nothing
   * - ``hot_sets``
     - One to three sets with five to ten blocks each, in six phases with their own thresholds and refresh stalls up to 50 %. Events of one set follow each other in consecutive cycles, entries are evicted and floors rise. Fails unless floors rise and both reasons are raised
   * - ``many_sets``
     - A pool of three blocks per set and 5 % new blocks, in four phases. Fails below 500 requests
   * - ``backpressure``
     - Refresh stalls of 80 to 97 %, so that the queue fills, requests are kept pending and the walk sends them. Fails unless both happen
   * - ``held_port``
     - The port is held while 16 requests fill the queue and ten more are kept pending, four of them in one set. A fifth block of that set then evicts one of them and its request is counted lost. The other pending blocks are read again before the port opens, so the walk must send their new counts. Three rounds, the port open or stalling at random. Fails unless 27 requests come from the walk
   * - ``walk_traffic``
     - Six requests kept pending in two sets, then sent by the walk while senses and decodes of other sets go on, in three rounds. Fails unless all 18 come from the walk
   * - ``queue_timing``
     - A request raised with the queue full and one handshake 1 to 9 cycles after its event is taken. It must be queued directly for 1 to 7 cycles and kept pending for 8 and 9
   * - ``pending_window``
     - Four entries of one set with counts 4, 6, 7 and 8. The count-4 entry raises a request, and a fifth block of the set misses 1, 2, 4, 7, 8 or 9 cycles after the raise, with the queue empty and with it full. With the queue full the miss must find the raising entry pending, so it evicts the count-6 entry and nothing is lost
   * - ``settings``
     - Each step weight alone at 255, each term weight alone with its field at 0, at the end of a shift and at its largest value, 60 random weight sets with the retention threshold on the score and one above it, read-disturb thresholds of 0, 1, 37 and 0xFFFFF, retention thresholds of 0 and 0xFFFF, ``ENABLE`` clear under traffic, and every field changed every few cycles under traffic
   * - ``saturation``
     - One block read with 149,800 senses of seven strobes raises one READ_DISTURB at 0xFFFFF with the threshold at 0xFFFFF. It is then evicted by a fifth block while the other three ways are pending, so the set floor and ``status_o.floor_max`` read 0xFFFFF and the new entry starts there. Scores past 16 bits, which the test requires, then a sum of exactly 0xFFFF and one of 0xFFFE against a threshold of 0xFFFF
   * - ``erase``
     - An erase that hits (the block raises again), one that misses, one while disabled, one during the sweep, an erase and a sense of one block pushed in the same cycle (the erase goes first, so the sense raises nothing), an erase of a pending entry (dropped and not counted lost), and erase-heavy traffic on hot sets
   * - ``clear``
     - Clears during traffic with the port held: requests of earlier events still arrive, pending ones are counted lost and events during the sweep are dropped. A second clear during the sweep is ignored, with ``wl_bits_i`` changed before it, and the next clear loads the new copy of W
   * - ``split``
     - ``wl_bits_i`` changed in mid-traffic through values from 0 to 23. Blocks follow the copy until the next clear
   * - ``back_to_back``
     - One sense a cycle for 3,008 senses of one block and for 3,000 senses of twelve blocks of one set, with ``sense_ready_o`` required high throughout. Senses and decodes of one block from two sources at once must take one event a cycle. Prints the cycles from queueing to handshake
   * - ``arbiter``
     - All four sources on one block and a second block of its set, with erases rearming RETENTION requests at a threshold of 0, so each decode shows the count that the order of the arbiter gives
   * - ``reset``
     - Eight resets of one to four cycles in mid-traffic, some with the port held or during a clear's sweep, with the sources offering through the reset into the first cycle after it. Half of them come after a change of ``wl_bits_i``, and two have a clear pulse in the first cycle after reset, which must be ignored. New events after the sweep must count from zero under a copy of W of 10. Prints how often each ready was high in the first cycle after reset
   * - ``init``
     - 300 blocks, at most four a set, counted to 35 before a reset from random initial state. One sense of each afterwards, with a threshold of 0, must raise READ_DISTURB with a count of 1
   * - ``random``
     - Twelve phases with random pools, thresholds and stalls, each with a clear, an ``ENABLE`` toggle, a reset or a ``wl_bits_i`` change during traffic
   * - ``sweep_edges``
     - Senses or decodes that raise at any count, taken in the cycle before a clear pulse (its request must arrive), in the cycle of the pulse, in the last cycle of the sweep (both dropped) and in the first cycle after it (it must arrive). Four rounds after a clear, with ``wl_bits_i`` changed in the cycle of the pulse (the copy takes the new value) or in the cycle after it (the copy keeps the old one), and four after resets of two to five cycles
   * - ``clear_full``
     - A request kept pending in every way of every set behind a full queue, then a clear with the port held. ``lost_o`` must count four times ``HEALTH_SETS``, and exactly the 16 queued requests must arrive afterwards

A test named in ``dv/health/known_failing.txt`` (as ``TEST_ent`` or
``TEST_cli``) is reported apart, with its reason. The list is empty.

LLR adaptation testbench
------------------------

``dv/adapt`` drives ``ks_adapt`` alone, built with ``HOST_CTX`` = 256 and
``MAX_Z`` = 256 (enterprise) and with 64 and 128 (client).
``dv/adapt/run.sh BUILD_DIR [TEST...]`` builds both and runs every test on
each with the seed of its place in the test list. It writes ``TEST_ent.dat``
and ``TEST_cli.dat`` to the ``cov`` folder.

The soft decoder model dispatches one frame at a time. It requests the rows
of the codeword (1 to 152 beats, or 76 in the client size) in beat order, and
in plane order within a beat, with at most eight requests outstanding, and the
data comes back in order 4 to 8 cycles after each request. A request in the
cycle in which data returns counts that data as still outstanding. The model
then reports the result and starts a converged frame's payload in the first
cycle after the result in which the credit is high, with random gaps between
the beats. Its next dispatch follows the last payload beat or the failed
result. K is any multiple of 8, so the last payload beat carries padding bits,
and those, the rows past the payload and the planes that a frame does not use
hold random values. Soft indices follow a channel of the test's noise, or the
two extreme shapes that ``clip`` and ``saturation`` need.

Each converged frame gets its verdict 8 to a few thousand cycles after its
last payload beat (5 in ``collide``, 2 in ``verdict_gap``), in random order among the verdicts that
are due, and verdicts of contexts without an entry are mixed in. A context is
used again only after its verdict, and only once the model holds no entry of
it, because recovery takes far longer than an add waits before it dispatches
the context's next decode. The profile unit model takes set writes with its
ready low for three cycles after each write and with random stalls, and it
applies a write to its copy of the LLR table only while the profile's
``ADAPT_MASK`` bit is set in the cycle of the handshake. Register accesses
come one at a time.

In every cycle the testbench hands the taps, the settings, the clear pulse,
the set write handshake and the register requests to the reference model
``ks_ref_adapt`` (``dv/ref/ks_ref_adapt_pkg.sv``). It holds the frame rules,
the queue of four paired by context, the bins with their saturation and
decay, the update rule and the add, update, sweep and bin read timeline of
`Adaptation timing` in the specification, cycle by cycle. Its functions (lg,
the update values, frame counts, the either-set rule of a frame's set fetch
window) serve the top-level tests too. These are checked against it:

- Every set write: offered in exactly the cycle that the model gives (19
  cycles after the verdict when the bins are free, the cycle after the
  previous write was taken), held while it waits, with its key, its mask and
  the values under the mask, each within -15 to +15.
- Every add that leaves ``ks_adapt_queue``, which must carry the counts of
  the frame of the context its entry holds.
- Every register answer, in its cycle (two cycles after an ``ADAPT_BIN_ADDR``
  request or after a read is served) and with its data.
- ``SWEEP``, ``UPDATE`` and ``LAST_KEY`` in every cycle, and ``QUEUE`` once no
  entry has been taken or freed for three cycles, because each event reaches
  the flops with its own lag. In reset the status must read 0x1, and after
  reset ``SWEEP`` must read 1 for exactly 128 cycles.
- The statistics as running totals, equal to the model's at the end. An add
  or an update start may be counted one cycle late, and a drop up to three
  cycles late, because the model takes a verdict in v + 2, the cycle before
  ``ks_adapt_queue`` matches it, and offers its add from the match.
  ``stat_timing`` requires the event of every add and update start in the
  cycle after it, where the specification puts the unit's statistics flops.
- The credit, while a converged frame waits for it, once the model's value
  has held for four cycles: low while the frame is counted and four entries
  are held, high otherwise. A counted frame that starts its payload with no
  entry free fails the test.
- No control output is unknown out of reset.

Where the wording of the specification allows two readings, the model takes
these. A bin read that arrives while the bins are free is served in the cycle
of its request. The pulse cycle of a clear still serves a read when the bins
are free, and the sweep writes line 0 in the first cycle after the pulse in
which the bins are free.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``basic``
     - Six frames of one key in turn, three and seven strobes, window 12, each updating the four profiles of group 0, with the key read back after each
   * - ``random``
     - Six phases of random settings, groups, masks, keys, K, verdict delays, failed verdicts, frames that do not converge, member frames, unmatched verdicts and set write stalls, with bin reads during the traffic
   * - ``verdict_order``
     - Verdicts held 100 to 2,000 cycles and given in random order and in order, so the queue fills and a counted frame waits for the credit
   * - ``unmatched``
     - Verdicts of contexts without an entry at up to 60 % of the free cycles, beside member frames
   * - ``failed``, ``not_converged``
     - Half the verdicts failed, or half the frames not converged, each drop counted once
   * - ``clear``, ``disable``
     - 25 clears, or disables of up to 40 cycles, during traffic with verdicts held up to 1,500 cycles, so they hit frames waiting for verdicts, for the credit, in mid-payload and during updates. The verdicts of dropped entries must free them
   * - ``clip``
     - Frames of only the two extreme soft indices at gains 0xFF, 0x10 and random, so both clip limits are written
   * - ``saturation``
     - 24-bit counts saturated in one key. Every add is followed by a disable in the cycle after its line read, so it completes without an update; a last frame then updates the saturated key
   * - ``window``
     - Windows 12 and 22 (a key past 2^22 bits, updated twice), then the window lowered to 13 under a key that holds more, updated at its next add
   * - ``decay``
     - Halving and clearing in turn, every count read back
   * - ``min_count``
     - Minimum counts of 0, 1, 500, 3,000, 20,000 and 0xFFFFF
   * - ``strobes``
     - Three- and seven-strobe frames in turn, so a three-strobe frame loads over index rows that a seven-strobe frame left
   * - ``credit``
     - Verdicts held 3,000 to 6,000 cycles so four entries are taken, with frames of masked profiles, member frames and frames dispatched while disabled, none of which may wait for the credit
   * - ``reset``
     - Six resets in mid-update, each released with an ``ADAPT_BIN_ADDR`` read or write or an ``ADAPT_BIN_DATA`` read in the first cycle, which must be answered in its cycle after the sweep
   * - ``member``
     - Member frames alone (none may be counted), then mixed with host frames
   * - ``reg_wait``
     - Bin reads back to back during adds, updates with stalled set writes, and clears
   * - ``mask_live``
     - A mask bit cleared during an update of all 16 profiles, so later set writes to that profile are dropped
   * - ``collide``
     - A clear or a disable in the cycle of a dispatch, a result, a first payload beat or a verdict, or one to five cycles after it, on frames whose every add starts an update. Fails unless a clear or a disable meets a verdict of a held entry while the verdict is still in the delay stages
   * - ``stat_timing``
     - Adds, drops, updates and a clear, with the cycle of every add and update start and of ``UPDATE`` checked
   * - ``rule_values``
     - Seven updates whose values were worked out by hand from the update rule, apart from the model: rounding of halves, both clip limits, gains 0 and 255, a minimum count that keeps some indices, an index with no bits, three strobes, payloads of only zeros or only ones, and the halved and cleared counts read back
   * - ``verdict_gap``
     - Verdicts exactly two cycles after the last payload beat, the nearest that the port contract allows, with every add checked to carry the counts of its own frame, then four verdicts in consecutive cycles with the queue full and a counted frame waiting for the credit

A test named in ``dv/adapt/known_failing.txt`` (as ``TEST_ent`` or
``TEST_cli``) is reported apart, with its reason. The list is empty.

The register file's refusal of a window value outside 12 to 22 cannot be
reached here, because the testbench drives ``cfg_i`` directly.

Coverage
--------

``make test`` builds every testbench once with Verilator line and user
coverage (``--coverage-line --coverage-user``), and every test writes its own
data file to the ``cov`` folder of its suite (for example
``build/top_ent/cov/clean.dat``). The configuration file
``dv/coverage/rtl_only.vlt`` turns coverage off in the testbench and in the
ASAP7 macro models, so only files under ``rtl/`` carry coverage points.
``make coverage`` runs no test. It merges and checks the data that the last
``make test`` left in the build folder.

At its start ``make test`` records a digest of ``rtl/`` and ``dv/``, and at its
end it lists every data file in ``build/coverage/manifest.txt``. ``make
coverage`` fails when the manifest is missing, when the sources have changed
since the run, when a data file is missing, added or rewritten after the run,
or when the run had a failed test, whose data may be missing. Each data file counts for one or both builds as listed in
``dv/coverage/data_sets.txt``. The top-level runs and the unit runs with the
sizes of one build count for that build. Unit runs with the sizes of neither
build (tracker, library, small staging pool, member path) run the same RTL
lines and count for both. The data of each build is merged with
``verilator_coverage --write`` into ``build/coverage/ent.dat`` and
``cli.dat``, and written as lcov data (``ent.info``, ``cli.info``) that
``genhtml`` can show.

Lines and branches are counted from Verilator's coverage points in the files
of the build's file list (``rtl/ks_ldpc_ent.f`` or ``rtl/ks_ldpc_cli.f``). A
point counts once per source place, summed over every instance and every data
file of the build.

- Lines: Verilator places a line point on every procedural block, on every
  arm of a case statement or of an else-if chain, and on each arm of a
  two-way if. A source line counts when it lies inside such a point, and it is
  covered when one of its points was hit. Continuous assignments, declarations
  and assertions carry no points, and neither do the generate branches that a
  build does not elaborate.
- Branches: the points that Verilator marks as branch points (page
  ``v_branch``). These are the two arms of every if that is not part of an
  else-if chain, where an if without else counts its implied else, and the
  two arms of every ``?:`` on the right side of an assignment. The arms of
  case statements and else-if chains are line points in Verilator's data and
  count only as lines.
- Cover points (``KS_COVER``, a ``cover property``) are not lines. They are
  checked by name in the table below.

Note that the ``BRDA`` records that ``verilator_coverage --write-info``
writes are not used for the branch figure, because it writes one for every
point on a line that holds more than one point, of whatever kind.

Each build must reach 90 % of its lines and 90 % of its branches.
``build/coverage/ent_files.txt`` and ``cli_files.txt`` give the figures of
each file, and ``ent_gaps.txt`` and ``cli_gaps.txt`` list every line and
branch left uncovered.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the build, the
kind of point, the file, a piece of text that occurs on exactly one line of
the file, and the reason. An entry may also take a whole function. An entry
that matches no point of its build, or whose point is hit, fails ``make
coverage``. The exclusions are of four kinds:

- Constant functions, which run only at elaboration to set localparams
  (``ks_crc32``, ``ks_popcount``, the RAM wrappers' macro choice and the
  statistics address checks of the step and health counters).
- The arms of ``col_groups`` in the hard decoder that end in a return.
  Verilator counts an arm after its last statement, and a return leaves the
  function before that, so these arms never count whether they run or not.
- Default arms of case statements that name every state of their enum.
- In the enterprise build only, the soft decoder lines for three and four
  sub-circulant passes, which 128 lanes and Z up to 256 never need.

The soft decoder unload's step to the next word of a chunk is reached only
with three or more sub-circulant passes, so no enterprise frame takes it. It
is not excluded, because it now sits in an ``always_comb`` block that
Verilator evaluates before the first reset, from random initial state, and
counts as hit there.

Coverage results
----------------

The figures below come from the clean-clone run of ``.ci/run`` on ba622ff,
with the exclusion list of 5852455, which no longer excludes the LLR table's
default arm. Its ``make test`` counted 12,690 checks and passed, and its
``make coverage`` passed with all 125 cover points of `Cover points`_ hit.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
     - Cover points
   * - Enterprise
     - 6,589 of 6,599 (99.85 %)
     - 2,255 of 2,259 (99.82 %)
     - 125 of 125
   * - Client
     - 6,593 of 6,601 (99.88 %)
     - 2,255 of 2,259 (99.82 %)
     - 125 of 125

That run excluded 75 lines and 13 branches in the enterprise build and 73
lines and 13 branches in the client build. Each top-level test is limited to 900 s of
CPU time, so a loaded machine does not cut a run short.

Cover points
------------

Every cover point in the table below is a ``KS_COVER`` in the RTL, and each
must be hit in the data of the last ``make test``. ``make coverage`` reads the
hit counts from the merged data files. It fails on a named point that is not
hit or is missing from the data, and on a ``KS_COVER`` of the RTL that
neither this table nor the list under `Coverage gaps`_ names. ``python3
dv/coverage/check.py hits build`` lists the tests that hit each point, and the
last column names some of them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Event
     - Hit by
   * - ``ks_soft_dec_read.hazard_stall_c``
     - Soft decoder
     - A column read stalls on the APP scoreboard (its write-back is pending)
     - Soft decoder unit ``mixed``, ``random``
   * - ``ks_soft_dec_read.pair_stall_c``
     - Soft decoder
     - The second word of a pair stalls on the scoreboard
     - Soft decoder unit ``xchk``, top-level ``soft_rate``
   * - ``ks_soft_dec_read.bypass_c``
     - Soft decoder
     - A read takes the APP value from the write-back bypass
     - Soft decoder unit ``mixed``, ``random``
   * - ``ks_soft_dec_read.credit_stall_c``
     - Soft decoder
     - A read waits for a credit of the edge FIFO
     - Soft decoder unit ``credit``
   * - ``ks_soft_dec_read.held_stall_c``
     - Soft decoder
     - The last read of a sub-layer waits while the result of the sub-layer before is not yet taken
     - Soft decoder unit ``held``
   * - ``ks_hard_dec_core.cycle_stop_c``
     - Hard decoder
     - A frame caught in a two-word cycle ends before its iteration limit
     - Hard decoder unit ``tiny``, ``held``, ``fail``, ``settings``
   * - ``ks_soft_dec.syndrome_pass_c``
     - Soft decoder
     - A syndrome pass ends
     - Soft decoder unit ``limits``, ``fail``
   * - ``ks_soft_dec.early_stop_c``
     - Soft decoder
     - A converged frame drains with reads still in the FIFO
     - Soft decoder unit ``reload``, ``random``
   * - ``ks_soft_dec.flush_behind_load_c``
     - Soft decoder
     - The next frame is loaded while the discarded work of a stopped frame still drains
     - Soft decoder unit ``flush``
   * - ``ks_soft_dec.split_pass_c``
     - Soft decoder
     - A layer is decoded in sub-circulant passes
     - Soft decoder unit ``mixed``, ``fail``
   * - ``ks_soft_dec.payload_stall_c``
     - Soft decoder
     - The payload output is held by backpressure
     - Soft decoder unit ``random``, ``mixed``
   * - ``ks_soft_dec_write.verdict_wait_c``
     - Soft decoder
     - A layer result waits at the write side
     - Soft decoder unit ``xchk`` and top-level ``stripe_one``, client build only
   * - ``ks_soft_dec_write.discard_c``
     - Soft decoder
     - Queued writes are discarded at an early stop
     - Soft decoder unit ``random``, ``profiles``
   * - ``ks_soft_dec_write.clean_verdict_c``
     - Soft decoder
     - A clean verdict is registered
     - Soft decoder unit ``reload``, ``random``
   * - ``ks_soft_dec_order.bank_wait_c``
     - Soft decoder
     - A list beat waits at the start of a block row because both row buffers are taken
     - Soft decoder unit ``single``, ``random``, ``reopen``, ``speed``
   * - ``ks_soft_dec_order.single_entry_row_c``
     - Soft decoder
     - A block row of a single circulant is written to the list copy
     - Soft decoder unit ``single``
   * - ``ks_soft_dec_order.full_row_c``
     - Soft decoder
     - A block row of 152 circulants has arrived
     - Soft decoder unit ``profiles``, ``random``
   * - ``ks_soft_dec_order.row_zero_behind_c``
     - Soft decoder
     - Block row 0 is taken for writing directly behind the last block row
     - Soft decoder unit ``reload``, ``norm_low``
   * - ``ks_softbit.conflict_stall_c``
     - Soft-bit assembler
     - A beat stalls on a bank of the held write-back
     - Staging unit ``random``, ``pressure``
   * - ``ks_softbit.row_stall_c``
     - Soft-bit assembler
     - A beat stalls on a row with a write pending
     - Staging unit ``conflict``, ``soft``
   * - ``ks_softbit.defer_read_c``
     - Soft-bit assembler
     - A write-back gives way to the head's reads and is held
     - Staging unit ``conflict``, ``soft``
   * - ``ks_softbit.defer_write_c``
     - Soft-bit assembler
     - A write-back shares a bank with the held one and is held in turn
     - Staging unit ``conflict``, ``soft``
   * - ``ks_softbit.two_writes_c``
     - Soft-bit assembler
     - The held write-back and the next one land in the same cycle
     - Staging unit ``conflict``, ``soft``
   * - ``ks_crc32.short_last_c``
     - CRC
     - A last beat carries fewer than 32 bytes
     - Library ``lib``, stripe unit member path
   * - ``ks_crc32.single_beat_c``
     - CRC
     - A message of one beat
     - Library ``lib``, stripe unit member path
   * - ``ks_recovery_core.history_read_c``
     - Recovery sequencer
     - A history read is requested
     - Top-level ``recovery_bound``, ``rec_steps``
   * - ``ks_recovery_core.retry_read_c``
     - Recovery sequencer
     - A retry read is requested
     - Top-level ``random_mix``, ``recovery_bound``
   * - ``ks_recovery_core.valley_walk_c``
     - Recovery sequencer
     - A valley walk read is requested
     - Top-level ``recovery_bound``, ``soft_interleave``
   * - ``ks_recovery_core.soft_read_c``
     - Recovery sequencer
     - A soft read is requested
     - Top-level ``soft_interleave``, ``recovery_bound``
   * - ``ks_recovery_core.history_ok_c``
     - Recovery sequencer
     - A host job ends OK at the history step
     - Top-level ``rec_steps``
   * - ``ks_recovery_core.retry_ok_c``
     - Recovery sequencer
     - A host job ends OK at the retry step
     - Top-level ``rec_steps``, ``rec_stats``
   * - ``ks_recovery_core.valley_ok_c``
     - Recovery sequencer
     - A host job ends OK at the valley step
     - Top-level ``valley_edges``, ``soft_interleave``
   * - ``ks_recovery_core.soft_decode_ok_c``
     - Recovery sequencer
     - A host job ends OK at the soft decode step
     - Top-level ``recovery_bound``, ``soft_interleave``
   * - ``ks_recovery_core.stripe_ok_c``
     - Recovery sequencer
     - A host job ends OK by stripe rebuild
     - Top-level ``stripe_one``, ``stripe_mix``
   * - ``ks_recovery_core.valley_min_end_c``
     - Recovery sequencer
     - A valley read at ``VALLEY_RANGE`` minimum
     - Top-level ``valley_edges``
   * - ``ks_recovery_core.valley_max_end_c``
     - Recovery sequencer
     - A valley read at ``VALLEY_RANGE`` maximum
     - Top-level ``valley_edges``
   * - ``ks_recovery_core.place_wait_c``
     - Recovery sequencer
     - A job waits for a recovery place of its die
     - Top-level ``soft_interleave``, ``recovery_bound``
   * - ``ks_recovery_core.to_stripe_c``
     - Recovery sequencer
     - A job is handed to stripe rebuild
     - Top-level ``stripe_one``, ``stripe_two_fail``
   * - ``ks_recovery_core.timeout_c``
     - Recovery sequencer
     - A read timeout ends a job
     - Top-level ``release_race``, ``timeout_window``
   * - ``ks_recovery_core.late_done_c``
     - Recovery sequencer
     - A read ends after its job was finished by a timeout
     - Top-level ``timeout_window``
   * - ``ks_recovery_core.drained_c``
     - Recovery sequencer
     - A drained read releases its context
     - Top-level ``release_race``, ``timeout_window``
   * - ``ks_recovery_core.forward_write_c``
     - Recovery sequencer
     - An event reads the context written in the cycle before
     - Top-level ``timeout_window``, client build only, once
   * - ``ks_recovery_core.forward_last_c``
     - Recovery sequencer
     - An event reads the context written two cycles before
     - Top-level ``stripe_two_fail``, client build only, once
   * - ``ks_recovery_die.handover_c``
     - Recovery sequencer
     - A recovery place passes to a waiting job
     - Top-level ``soft_interleave``, ``recovery_bound``
   * - ``ks_recovery_die.wait_behind_c``
     - Recovery sequencer
     - A job waits behind another of its die
     - Top-level ``soft_interleave``, ``recovery_bound``
   * - ``ks_recovery_issue.deq_after_enq_c``
     - Recovery sequencer
     - A die queue is dequeued right after an enqueue of the same die
     - Top-level ``rec_flash_errors``, ``release_race``
   * - ``ks_recovery_issue.next_forward_c``
     - Recovery sequencer
     - A dequeue takes its successor link from the forwarding path
     - Top-level ``rec_flash_errors``, ``release_race``
   * - ``ks_recovery_issue.pick_wrap_c``
     - Recovery sequencer
     - The round-robin pick wraps around to a die below the pointer
     - Top-level ``random_mix``, ``cpl_backpressure``
   * - ``ks_recovery_out.update_before_finish_c``
     - Recovery sequencer
     - A tracker update leaves ahead of its finish
     - Top-level ``soft_interleave``, ``recovery_bound``
   * - ``ks_recovery_out.both_finish_c``
     - Recovery sequencer
     - A host and a member finish leave in one cycle
     - Finish queue unit ``both``, ``random``
   * - ``ks_recovery_timer.expired_dropped_c``
     - Recovery sequencer
     - A timer expires while the previous expiry still waits
     - Top-level ``timeout_window``
   * - ``ks_tracker.walk_full_c``
     - Threshold tracker
     - The erase queue is full
     - Tracker unit ``erase_full``, ``erase_random``
   * - ``ks_tracker.walk_multi_c``
     - Threshold tracker
     - A walk starts with more than one notification queued
     - Tracker unit ``erase_multi``, ``erase_full``
   * - ``ks_tracker.walk_update_drop_c``
     - Threshold tracker
     - An update of a block that the running walk serves is dropped
     - Tracker unit ``erase_hazard``, ``erase_during_walk``
   * - ``ks_tracker.walk_write_waits_c``
     - Threshold tracker
     - The write of a set that the walk has visited waits behind a transfer
     - Tracker unit ``erase_hazard``, ``erase_during_walk``
   * - ``ks_tracker.walk_line_taken_c``
     - Threshold tracker
     - A transfer is taken on a set that the walk has visited and not yet written
     - Tracker unit ``erase_hazard``
   * - ``ks_stripe.second_fail_c``
     - Stripe rebuild
     - A member fails, the second failure of the stripe
     - Top-level ``stripe_two_fail``, stripe unit ``two_fail``
   * - ``ks_enc_gear.straddle_c``
     - Encoder
     - A block column straddles two payload beats
     - Encoder unit ``random``, ``stream``
   * - ``ks_enc_acc.multi_group_c``
     - Encoder
     - A payload column of more than four circulants takes more than one accumulator cycle
     - Encoder unit ``random``, ``read_errors``
   * - ``ks_enc.read_error_c``
     - Encoder
     - A codeword whose read failed is dropped and completes READ_ERROR
     - Encoder unit ``read_errors``
   * - ``ks_enc.slots_full_c``
     - Encoder
     - Both codeword slots hold a complete codeword
     - Encoder unit ``backpressure``, ``random``
   * - ``ks_enc.request_held_c``
     - Encoder
     - A program request is held by backpressure
     - Encoder unit ``backpressure``, ``random``
   * - ``ks_enc_intake.cause_die_c``
     - Encoder
     - A descriptor is refused with cause 2, a die at or above ``NUM_DIES``
     - Encoder unit ``desc_error``, top-level ``program_desc_error``, client build only
   * - ``ks_enc_intake.cause_align_c``
     - Encoder
     - A descriptor is refused with cause 3, a source address off a 32-byte boundary
     - Encoder unit ``desc_error``, top-level ``program_desc_error``
   * - ``ks_enc_intake.cause_profile_c``
     - Encoder
     - A descriptor is refused with cause 1, a profile that is not valid
     - Encoder unit ``desc_error``, top-level ``program_desc_error``
   * - ``ks_enc_intake.cause_encodable_c``
     - Encoder
     - A descriptor is refused with cause 5, a valid profile that is not encodable
     - Encoder unit ``desc_error``, top-level ``program_desc_error``
   * - ``ks_enc_intake.empty_data_c``
     - Encoder
     - A job whose data part is empty is accepted, so nothing is read for it
     - Encoder unit ``boundary``, top-level ``program_boundary``
   * - ``ks_enc_intake.jobs_full_c``
     - Encoder
     - A checked descriptor waits because eight jobs are open until their completions leave the port
     - Encoder unit ``random``, ``backpressure``, ``slow_ports``, top-level ``program_desc_error``
   * - ``ks_enc_crc.crc_wait_c``
     - Encoder
     - The beat that carries the CRC waits for the CRC of its job
     - Encoder unit ``reset``, ``read_errors``
   * - ``ks_enc_crc.straddle_c``
     - Encoder
     - The CRC of a job straddles two payload beats
     - Encoder unit ``random``, ``boundary``, top-level ``program_boundary``
   * - ``ks_enc_crc.failed_job_c``
     - Encoder
     - The last beat of a job with a failed read leaves the CRC stage marked failed
     - Encoder unit ``read_errors``, top-level ``program_read_error``
   * - ``ks_enc_buf.both_full_c``
     - Encoder
     - Both codeword slots are owned
     - Encoder unit ``random``, ``backpressure``
   * - ``ks_enc_buf.both_complete_c``
     - Encoder
     - Both codeword slots hold a complete codeword
     - Encoder unit ``backpressure``, ``random``
   * - ``ks_enc_buf.parity_blocks_payload_c``
     - Encoder
     - A payload beat waits because a parity beat is written in the same cycle
     - Encoder unit ``stream``, ``throughput``
   * - ``ks_enc_out.request_held_c``
     - Encoder
     - A program request is held by backpressure
     - Encoder unit ``backpressure``, ``random``
   * - ``ks_enc_out.request_during_plane_c``
     - Encoder
     - A program request leaves while the plane before it is being sent
     - Encoder unit ``random``, ``stream``
   * - ``ks_enc_out.read_error_drop_c``
     - Encoder
     - A codeword whose read failed is dropped from its slot without a request or a beat
     - Encoder unit ``read_errors``, top-level ``program_read_error``
   * - ``ks_enc_out.planes_back_to_back_c``
     - Encoder
     - A plane starts in the cycle after the plane before it ends
     - Encoder unit ``random``, ``stream``
   * - ``ks_enc_cpl.cpl_held_c``
     - Encoder
     - A program completion is held by backpressure
     - Encoder unit ``backpressure``, ``random``
   * - ``ks_enc_cpl.release_held_c``
     - Encoder
     - A profile release is held by the profile unit
     - Encoder unit ``slow_ports``, ``random``
   * - ``ks_enc_cpl.read_error_cpl_c``
     - Encoder
     - A READ_ERROR completion is queued
     - Encoder unit ``read_errors``, top-level ``program_read_error``
   * - ``ks_enc_map.two_profiles_c``
     - Encoder
     - Both column map copies are valid and hold different profiles
     - Encoder unit ``reset``, ``random``
   * - ``ks_enc_map.hit_other_c``
     - Encoder
     - A job uses the column map copy that was not used last
     - Encoder datapath ``alternate``, encoder unit ``read_errors``
   * - ``ks_enc_map.refill_c``
     - Encoder
     - A column map fetch replaces a valid copy
     - Encoder unit ``random``, encoder datapath ``generated``
   * - ``ks_enc_gear.straddle_last_c``
     - Encoder
     - The last payload column straddles two payload beats
     - Encoder unit ``random``, encoder datapath ``each``
   * - ``ks_enc_gear.beat_aligned_end_c``
     - Encoder
     - The last payload column ends on a beat boundary (K mod 256 = 0)
     - Encoder unit ``random``, encoder datapath ``each``
   * - ``ks_enc_acc.full_degree_c``
     - Encoder
     - A payload column has a circulant in each of the 12 block rows
     - Encoder unit ``random``, encoder datapath ``random``
   * - ``ks_enc_acc.back_to_back_c``
     - Encoder
     - The first column of a job lands while the lambdas of the job before still wait for the solver
     - Encoder unit ``stream``, encoder datapath ``each``
   * - ``ks_enc_solve.shift_b_zero_c``
     - Encoder
     - A job with shift b = 0
     - Encoder unit ``random``, encoder datapath ``each``
   * - ``ks_enc_solve.emit_stalled_c``
     - Encoder
     - A parity column is held by the packer
     - Encoder datapath ``each``, ``alternate``
   * - ``ks_enc_pack.merge_c``
     - Encoder
     - The first parity beat is merged with payload bits of the last payload beat
     - Encoder unit ``random``, encoder datapath ``each``
   * - ``ks_enc_pack.aligned_c``
     - Encoder
     - The first parity beat holds no payload bit (K mod 256 = 0)
     - Encoder unit ``random``, encoder datapath ``each``
   * - ``ks_enc_pack.flush_c``
     - Encoder
     - The last parity column ends past a beat boundary, so its carry leaves as a beat of its own
     - Encoder datapath ``generated``
   * - ``ks_health_table.forwarded_set_c``
     - Health monitor
     - An event takes the set of an earlier event that is still being updated
     - Health unit ``saturation``, ``hot_sets``, ``arbiter``
   * - ``ks_health_table.floor_rise_c``
     - Health monitor
     - An eviction raises the floor of its set
     - Health unit ``hot_sets``, ``many_sets``, ``back_to_back``
   * - ``ks_health_table.walk_send_c``
     - Health monitor
     - The walk queues a pending request
     - Health unit ``held_port``, ``backpressure``, ``random``
   * - ``ks_health_table.lost_c``
     - Health monitor
     - A pending request is lost with its evicted entry or at a clear
     - Health unit ``backpressure``, ``random``, ``reset``, ``held_port``
   * - ``ks_health_table.saturated_count_c``
     - Health monitor
     - A sense count saturates at 0xFFFFF
     - Health unit ``saturation``
   * - ``ks_health.clear_in_sweep_c``
     - Health monitor
     - A clear pulse while a sweep runs, which is ignored
     - Health unit ``clear``, ``reset``
   * - ``ks_health_events.both_wait_c``
     - Health monitor
     - A sense and a decode event wait for the arbiter in one cycle
     - Health unit ``arbiter``, ``random``; top-level ``health_hot_set``, ``health_clear``
   * - ``ks_health_events.host_member_wait_c``
     - Health monitor
     - A completion's and a member's decode event wait in one cycle
     - Health unit ``arbiter``, ``random``; top-level ``stripe_verdicts``
   * - ``ks_health_events.erase_ahead_c``
     - Health monitor
     - An erase is taken while a sense or decode event waits
     - Health unit ``arbiter``, ``erase``; top-level ``health_meet``
   * - ``ks_health_events.drop_disabled_c``
     - Health monitor
     - A sense or decode event is dropped because the monitor is disabled
     - Health unit ``settings``; top-level ``clean`` and every test that leaves the monitor disabled
   * - ``ks_health_events.drop_sweeping_c``
     - Health monitor
     - An event is dropped because a sweep runs
     - Health unit ``clear``, ``sweep_edges``; top-level ``health_clear``, ``health_meet``
   * - ``ks_health_events.drop_clear_c``
     - Health monitor
     - An event is dropped in the cycle of a clear pulse
     - Health unit ``clear``, ``sweep_edges``, ``reset``
   * - ``ks_health_events.erase_disabled_c``
     - Health monitor
     - An erase is applied while the monitor is disabled
     - Health unit ``erase``, ``settings``; top-level ``health_erase_disabled``, ``write_map``
   * - ``ks_health_events.split_load_c``
     - Health monitor
     - A clear loads a new copy of W
     - Health unit ``split``, ``sweep_edges``; top-level ``health_split``
   * - ``ks_health_events.sense_full_c``
     - Health monitor
     - A sense event waits while the sense FIFO has no room
     - Health unit ``arbiter``, ``back_to_back``, ``random``
   * - ``ks_health_score.saturated_c``
     - Health monitor
     - A score above 0xFFFF saturates
     - Health unit ``saturation``, ``settings``
   * - ``ks_health_score.offset_floor_c``
     - Health monitor
     - The largest negative offset is -128
     - Health unit ``saturation``, ``random`` and most others
   * - ``ks_health_table.back_to_back_c``
     - Health monitor
     - A sense event takes the forwarded set of the sense event before it
     - Health unit ``back_to_back``, ``hot_sets``; top-level ``health_hot_set``, ``health_meet``
   * - ``ks_health_table.pending_raise_c``
     - Health monitor
     - A raised request finds the queue full and is kept pending
     - Health unit ``held_port``, ``pending_window``; top-level ``health_held``, ``health_refresh_bp``
   * - ``ks_health_table.track_out_c``
     - Health monitor
     - The block followed by the count bound check is outside the table with senses counted
     - Health unit ``hot_sets``, ``pending_window``; top-level ``health_hot_set``
   * - ``ks_adapt_frame.credit_held_c``
     - LLR adaptation
     - The credit is held for a counted frame while four entries are taken
     - Adaptation unit ``credit``, ``verdict_order``, ``clear``, ``random``
   * - ``ks_adapt_frame.flush_before_open_c``
     - LLR adaptation
     - A clear or a disable drops a counted frame before its first payload beat
     - Adaptation unit ``collide``
   * - ``ks_adapt_queue.full_c``
     - LLR adaptation
     - All four queue entries are held
     - Adaptation unit ``verdict_order``, ``credit``, ``random``
   * - ``ks_adapt_queue.verdict_on_dropped_c``
     - LLR adaptation
     - A verdict frees the entry of a frame dropped earlier
     - Adaptation unit ``clear``, ``disable``, ``collide``
   * - ``ks_adapt_queue.flush_in_delay_c``
     - LLR adaptation
     - A clear or a disable while a verdict is still in the delay stages ahead of its match
     - Adaptation unit ``collide``
   * - ``ks_adapt_queue.unmatched_c``
     - LLR adaptation
     - A verdict whose context has no entry is ignored
     - Adaptation unit ``unmatched``, ``random``
   * - ``ks_adapt_queue.flush_with_passed_c``
     - LLR adaptation
     - A clear or a disable while a passed frame waits for its add
     - Adaptation unit ``collide``
   * - ``ks_adapt_bins.clear_in_add_c``
     - LLR adaptation
     - A clear comes while an add is past its line read, so the add starts no update
     - Adaptation unit ``collide``
   * - ``ks_adapt_bins.read_beats_add_c``
     - LLR adaptation
     - A waiting bin read goes ahead of an add in the same cycle
     - Adaptation unit ``reg_wait``, ``random``
   * - ``ks_adapt_bins.read_in_update_c``
     - LLR adaptation
     - An ``ADAPT_BIN_DATA`` read waits while an update runs
     - Adaptation unit ``reg_wait``
   * - ``ks_adapt_update.clip_high_c``
     - LLR adaptation
     - A written value is clipped at +15
     - Adaptation unit ``clip``
   * - ``ks_adapt_update.clip_low_c``
     - LLR adaptation
     - A written value is clipped at -15
     - Adaptation unit ``clip``
   * - ``ks_adapt_update.group_empty_c``
     - LLR adaptation
     - An update finds no profile in its key's group
     - Adaptation unit ``groups``
   * - ``ks_adapt_update.wr_stall_c``
     - LLR adaptation
     - A set write waits for the profile unit
     - Adaptation unit ``basic``, ``random``, ``mask_live``
   * - ``ks_adapt.disable_flush_c``
     - LLR adaptation
     - A disable drops the frames not yet added
     - Adaptation unit ``disable``, ``collide``, ``saturation``
   * - ``ks_adapt.verdict_in_update_c``
     - LLR adaptation
     - A verdict of a queued frame comes while an update runs
     - Adaptation unit ``verdict_order``, ``groups``, ``random``
   * - ``ks_adapt.wr_masked_c``
     - LLR adaptation
     - A set write is taken while its profile's ``ADAPT_MASK`` bit is clear, so the profile unit drops it
     - Adaptation unit ``mask_live``

The three phase-one waits of the soft decoder and the double finish of the
recovery output need shapes of traffic that the other tests do not make:

- A read waits for a credit only with 160 decode reads in flight. Every read
  in flight holds its own APP word, because a read never passes a write-back
  still due on its word (``issue_not_pending_a`` and the proved
  ``app_read_after_write_a``). A frame must therefore use more than 160 APP
  words (``nb`` x m, with m the sub-layer count), so a frame that is not split
  (m = 1, ``nb`` at most 152) can never wait for a credit. In the enterprise
  build a frame is split only for Z above 128. The ``credit`` test decodes one
  block row over all 152 columns, whose sub-layers never wait on each other
  (``soft_wide_z144`` in the enterprise build, ``soft_wide_z64`` in the client
  build).
- The last read of a sub-layer waits for the result register while the
  result of the sub-layer before is not yet taken. Phase one takes about five
  cycles from a read to its result, so this needs sub-layers shorter than that
  which do not wait on each other. The ``held`` test uses rows of two and
  three circulants in which neighbouring rows share no column
  (``soft_light_z128``), in both builds.
- The next frame is loaded behind the drain of a stopped frame only when the
  discarded reads outlast the stopped frame's payload and the next frame's
  list fetch and load. Phase one is ahead of phase two by about one sub-layer,
  plus three reads for every iteration boundary, up to the FIFO depth, so this
  takes a frame that turns clean after many iterations and has a short
  payload. The ``flush`` test decodes reads of ``soft_halves_z32``, whose rows
  alternate between two halves of the columns, that the generator picked for
  taking 20 or more iterations, each followed by a frame of ``z32_n8``.
- A host finish and a member finish leave in one cycle when the completion
  queue opens its port, after its tag lookup, in the first cycle in which a
  member finish is offered. The stripe unit takes a member finish in the cycle
  it is offered, so the member finish must be loaded in the cycle before the
  port opens, at least two cycles after the host finish, for example behind
  its own tracker update. The top-level
  tests have not hit this window. The finish queue testbench drives it
  directly. It also holds a member finish with the stripe unit's ready low,
  an arm of ``ks_recovery_out`` that the block never takes, because the
  stripe unit holds its ready high in every cycle after reset.

The soft decoder tests count each wait from inside the decoder, and check
that no decode read is issued with 160 reads in the FIFO, that no last read is
issued while a sub-layer result waits, and that the next frame does not start,
and the APP is not written, until the discarded reads have drained. Each
frame's result and payload are checked against the reference model.

Coverage gaps
-------------

Every ``KS_COVER`` of the RTL is named in the table above, so no cover point
is listed as a gap. A cover point listed in a table under this heading would be
reported by ``make coverage`` without failing it.

The lines and branches below stayed uncovered in the run on ba622ff named
under `Coverage results`_, in both builds unless noted. Line numbers are those
of the current files.
The places are real behaviours without a test unless the reason says
otherwise. That run also left the health counter address function of
``ks_regs_stat.sv`` uncovered. It runs only at elaboration and is now excluded
with the other constant functions, so it is no longer a gap. It also left the
arm of ``ks_adapt_bins.sv`` that answered a write of ``ADAPT_BIN_DATA``
uncovered. The register file refuses that write itself with PSLVERR and
``ErrApbReadOnly`` and never forwards it, so the arm was removed, and the
assertion ``bin_data_read_only_a`` fails if such a write reaches the unit.

.. list-table::
   :header-rows: 1

   * - Place
     - What is not reached
   * - ``ks_recovery_step.sv`` lines 351 to 355
     - A failed decode of a member context that the stripe unit has already stopped. The run on 3bab059 counts these lines as hit in the client build, but only in ``program_reset``, which starts no stripe job. The top-level testbench counts, by kind, the events that the sequencer takes for a stopped member context. In a later ``CORES=2 make test`` with ``stripe_stop_decode`` added (6,716 passed, 0 failed), only ``stripe_two_fail``, ``stripe_stop_slot``, ``stripe_reload`` and ``stripe_stop_decode`` take such events, and only ``stripe_stop_decode`` takes a failed decode, in both builds. The line counts that the same run gives ``program_reset`` (both builds) and ``soft_rate`` (enterprise build) are therefore evaluations of the combinational block on an event that it does not take. ``stripe_stop_decode`` was written for this arm, and with it ``make coverage`` reports these lines as hit in both builds
   * - ``ks_recovery_step.sv`` line 482, ``cond_then``
     - A context that takes a recovery place and, in the same event, finishes or goes to stripe rebuild. The specification puts the history lookup between a failed first decode and any finish or hand-over to rebuild, even with the budget spent. The two events that it leaves open do not reach this arm in either build: a waiter with a spent budget admitted when the place is given up (``stripe_late_place``) and a miscorrected first read whose write fails (``miscorrect``). Whether another sequence at the ports reaches it has not been analysed
   * - ``ks_staging_pool.sv`` line 321, ``cond_then``
     - A slot request for no slots. The specification allows only requests for one, two or three slots (Staging), so this arm cannot be reached through the specified interface
   * - ``ks_intake.sv`` line 717
     - The default arm of the tracker tap's state case. Its two state bits hold exactly the four states, so no encoding reaches it
   * - ``ks_health_table.sv`` lines 73 to 75
     - The case items of the slot function. Every decode and erase runs them, and the function's first line has about 275,000 hits, so their zero count is taken to be the way Verilator counts a case inside a function. That cause has not been confirmed
   * - ``ks_regs.sv`` line 594
     - The default arm of the local register write decode. No APB write reaches it. Read-only writes and refused values are answered before it, the profile and LLR registers go to the profile unit, and every other writable register of the map has an arm of its own. The top-level test ``write_map`` writes each of the 4,096 APB addresses in both builds, gets the specified answer at each and does not reach the arm
   * - ``ks_hard_dec_core.sv`` line 614, ``cond_then``
     - A check cycle in which the next iteration is already issued. The hard decoder test ``tiny`` was written for this arm and does not reach it in either build. Whether any sequence at the decoder's ports reaches it has not been analysed
   * - ``ks_enc_intake.sv`` lines 127 and 128, enterprise build only
     - A program descriptor whose die is at or above ``NUM_DIES``. The die field is 7 bits wide and the enterprise build has 128 dies, so no descriptor reaches this arm there. The client build reaches it (``desc_error``)
   * - ``ks_enc_solve.sv`` line 111
     - The default arm of the solver's state case. The case names all four states of its 2-bit enum, so no encoding reaches it

Formal proofs
-------------

You run every proof in ``dv/formal`` with ``make formal``. SymbiYosys runs at
most four proofs at a time (set ``FORMAL_JOBS`` to change it), each under the
time limit in its ``.sby`` file. The target fails when a proof fails, runs out
of time or ends undecided, and when ``sby`` or an engine that a proof names is
missing.

Each property is written once in the RTL with ``KS_PROVE``, as one expression
on the clock. In simulation ``KS_PROVE`` is a concurrent assertion like
``KS_ASSERT``, so every testbench run checks it. When ``FORMAL`` is defined,
Yosys reads it as a clocked assertion and drops the ``KS_ASSERT`` checks,
because the proof flow takes no implication or sequence. The shadow state
that the properties need (a count per slot or context on its free list, a
followed FIFO entry or descriptor, the write-backs due on an APP word) is
placed after the last check of each module, inside ``ifndef KS_ASSERT_OFF``,
so synthesis never sees it. Where the proof leaves a choice to the solver (the
FIFO entry or descriptor to follow, the APP word to watch), simulation follows
the next one whenever it is free and watches every word. The proof takes the
choice from ``ks_formal_free``, an empty module whose instances the scripts
delete so that the solver drives the output in every cycle.

Every harness starts in reset and leaves the reset free afterwards, so reset
in mid-operation is part of each proof. The harnesses constrain only these
inputs:

- Pool: requests have the forms that recovery makes (one slot and one strobe,
  two slots and three strobes, or three slots and seven strobes, soft reads
  never in the normal class, contexts in range), and the fields that only
  travel to the read record are zero. Decoder frees, releases, the waiting
  flags and the reserves are free.
- Intake: recovery releases only contexts that intake holds as busy, and the
  profile unit answers only acquires that it has taken. Descriptors, member
  requests and every ready are free.
- Soft decoder phase one: phase two pops an edge only after its issue, holds
  at most two popped edges before their write-back, and writes back the word
  of each decode edge once, in issue order. A frame starts only while the
  unit is idle and its edge FIFO is empty, and a frame start discards the
  write-backs still due, as phase two does after an early stop.

- Encoder codeword buffer: jobs offer their payload beats in job order, one
  or two beats of which the last may be left unwritten, and one or two parity
  beats, which may be offered from the cycle after the job's last payload beat
  is first offered. The harness reads and releases only complete slots, in
  slot order, and at most three jobs are open.
- Encoder output and completion order: the harness queues every job for
  completion and every job that passes for output, in creation order. Its
  model of the codeword buffer fills the slots in job order and completes
  them in fill order, with a plane of one or two one-bit beats, and frees a
  slot when the output stage releases it. At most two jobs are open, or three
  in ``enc_order3``. Every ready is free.
- Health table: events reach the table as the monitor hands them on, one a
  cycle and three cycles (``OpLatency``) after they are taken, and none is
  taken in a clear pulse cycle or while the table sweeps. Each is a sense,
  decode or erase. Keys, strobe counts (any of 0 to 7), scores, thresholds,
  the clear pulse and the refresh ready are free.
- Adaptation queue: contexts 0 to 7, more than the four entries, and
  zero counts. A frame opens an entry only while ``room_o`` is high, never in
  a flush cycle, only after the counts of the frame before it, and never
  while a verdict of its context would still reach the new entry. Counts come
  only after an open. A verdict may come while its frame's counts are on
  their way, and they then come within two cycles after it, as for a verdict
  at t + 2. A context has at most one verdict on its way to the match, and no
  verdict comes for a context whose passed frame waits for its add, because
  recovery takes far longer than an add waits before that context decodes
  again. The flush, the add ready, the keys and the verdicts' pass bits are
  free.
- Adaptation frame tracker: contexts 0 to 3, of which 0 and 1 are host
  contexts, and ``MAX_Z`` of 4, so the index buffer has three rows. The soft
  decoder takes a dispatch only while it holds no frame or in the cycle of
  the frame's last payload beat or failed result. It reports one result a
  frame, at least eight cycles after the dispatch, and staging rows return
  only while the frame loads, from eight cycles after the dispatch until
  before its result. After a converged result the first payload beat comes
  only after a cycle, from the result handshake on, in which ``credit_o`` was
  high. The beats carry the frame's context and the same ``bytes``, K is at
  most one codeword, and ``last`` is set on beat ceil(K / 256) - 1. The
  settings, the sweep, the flush, the room, the row requests and all data are
  free.
- Adaptation credit: the frame tracker, ``ks_adapt_count`` and
  ``ks_adapt_queue`` connected as in ``ks_adapt``, with contexts 0 to 5, of
  which 0 to 4 are host contexts, and ``MAX_Z`` of 2. The soft decoder
  follows the rules above, except that a result may come three cycles after
  its dispatch and no staging rows return. A context is dispatched only when
  it has no frame between dispatch and verdict and holds no queue entry,
  because recovery dispatches a context again far later than a passed frame
  waits for its add. A converged host frame may get its verdict from two
  cycles after its last beat, and a context with no frame in the decoder may
  get verdicts that match no entry. A context whose entry waits for its
  verdict gets no second verdict while the first is in the queue's three
  stages, because the queue pairs by context and checks that such a verdict
  finds the entry. The flush, the add ready, the pass bits and the settings
  are free.
  Both harnesses take the decoder's rules from one model of its taps
  (``ks_adapt_dec_env``), whose ``LOAD_CYCLES`` sets the least distance from
  a dispatch to its result.

The pool and intake proofs take the FIFO facts that they need as given (a free
list or recycle list returns only what entered it, and the pending queue
returns a descriptor after exactly the entries ahead of it). The FIFO proofs
establish these at the depths and kinds used there (four-entry queues of flops
and on a RAM). They use two-bit entries, and the FIFO control never looks at
the data, so the result holds for wider entries. In simulation the same facts
are checked as assertions of the pool and intake. The encoder order proofs
remove the FIFO checks of their two- and three-entry queues of flops instead,
so that the CRC and tag fields drop out of the model, and ``fifo_flops2`` and
``fifo_flops3`` prove those queues.

To close the induction, the encoder order harness adds invariants that place
every open job: on its model queues, in the codeword slots (filled in job
order, complete in fill order and marked sent once dispatched), in the output
stage's task, plane and finish queues with its request, credits, read position
and finish count, and in the completion queue. The scripts read the FIFO
arrays as flops (``--no-implicit-memories``), so that the invariants can name
their words. The invariants are written in the harness only, so no simulation
checks them.

The adaptation queue proof follows every context at the ports of
``ks_adapt_queue``: idle, open, dropped while it waits for its verdict, or
passed while it waits for its add, with the passed frames in verdict order.
A verdict is applied in the third cycle after its handshake, ahead of a flush
in that cycle, as the queue's port table states. In every cycle ``drop_o`` must
equal the frames that drop in it, an add must be the oldest passed frame with
the key it opened with, a passed frame must be offered from that cycle on
unless a flush comes, and ``room_o`` and ``queued_o`` must follow the entries
held with no lag. ``room_o`` must also be high in the cycle after a verdict
frees an entry (a failed verdict, or any verdict of a dropped entry) or an add
is taken, and a verdict may be matched only once its frame's counts are in.
So every counted frame is added once or dropped once, and the room that gives
the credit back returns four cycles after the verdict handshake that frees an
entry, or in the cycle after its add. The frame tracker
registers the credit from the room one cycle later, which ``adapt_frame``
and ``adapt_credit`` prove. How long a passed frame waits for its add depends on the bins, whose
ready this proof leaves free.

To close the induction, the adaptation queue harness adds invariants on the
queue's internals: the entry that holds each context and its state, at most
one entry a context, the passed entries in verdict order against the model's
order, the frame whose counts are still on their way, and the verdicts in the
three stages ahead of the match, of which only the last may not belong to
that frame. Like those of the encoder order, they are read with the entry
arrays as flops and are checked by the proof only.

The frame tracker proof follows the current frame as the counting rules see
it: not counted, counted without an entry, or holding an entry. ``credit_o``
must equal the registered value of "the frame is not counted or ``room_i``
is high", so it is high in the cycle after ``room_i`` is high and whenever
the frame is not counted. The open and the beats must follow the payload
beat handshakes by one cycle, the open with the tag and the key formed at
the dispatch and each beat with min(256, K - 256b) payload bits. ``drop_o``
must be high exactly in the cycle of a failed result or a flush that meets a
counted frame without an entry. The harness also counts each frame's opens,
drops and last beats at the outputs. A counted frame must end once, by a
drop before its first beat or by its last beat after one open, and a frame
that is not counted must leave no event. The index buffer must never be
written while it is read, and is read only within its rows. The script
deletes the index RAMs, so that their read data is free, and abc pdr closes
the proof without harness invariants.

The credit proof checks the credit where it matters, at the queue. Every open
must find a free entry, the frames that the frame tracker and the queue drop
in a cycle must add up to the counted frames that drop in it, and an add must
find a passed frame. ``credit_o`` must be high two cycles after an entry is
freed, which is five cycles after the verdict handshake that frees it or two
cycles after an add. The proof also checks the queue's pairing rules with the
real count pipeline: no verdict of a context is on its way to the match when a
frame of that context opens its entry, a verdict whose context holds a waiting
entry is matched, and only once that frame's counts are in. The open rule
follows from the dispatch rule and needs no assumption of its own. A bounded
run fails the open check when verdicts may come while the frame is in the
decoder, and the verdict check when a second verdict may follow the first
within the stages. Note that the credit can fall in mid-payload. When a
frame's own open takes the last free entry, ``credit_o`` falls two cycles
after the open while the frame's beats go on. The soft decoder looks at the
credit only before the first beat, so no payload is held. Because the credit
lags the opens by two cycles, it depends on the next frame's result coming at
least three cycles after its dispatch. The proof allows three, and a bounded
run of the same harness with two overflows the queue 18 cycles after reset. A
verdict at t + 2 is the earliest that the queue accepts. With t + 1 allowed, a
bounded run finds a one-beat frame whose verdict meets its own open, and
without that check a verdict matched before its counts are in.

To close the induction, the credit harness adds invariants: the frame
tracker's state against the decoder and the contexts, every entry against
its context's state with one entry a context, the passed entries in verdict
order, the counts on their way against the age of the last beat, each
verdict in the stages against the queue's copy and the counts still due, and
a free entry for a counted frame whose credit the decoder has seen. The entry
arrays are read as flops, as in ``adapt_queue``, and the dispatch rule also
names them.

The health table proof takes two facts as given. The fill checks of its
16-entry refresh queue are proved by ``health_queue``, which keeps only those
checks because the followed-entry checks do not finish at that depth. The set
memory returning the line last written to the set that is read
(``ram_read_a``) is assumed, because Yosys cannot name the words of a memory
in a property, and every ``dv/health`` run checks it as an assertion at both
sizes. To close the induction at depth 4 the harness adds invariants on the
table's internals: every op in flight works on its own block's set, the write
in flight carries the committed line of its set, and the read and merge
stages hold every commit but the one landing now. These are written in the
harness only, so no simulation checks them. Note that the script deletes the
pick of the followed key before ``prep``, because ``prep`` otherwise cuts the
31-bit pick down to the one-bit port of the refresh queue's own pick.

``health_table_cover`` runs the same harness in cover mode. It must reach,
within 50 cycles of reset, a queued request, a request kept pending, a pending request
sent by the walk, a lost request, a pending entry erased, a clear with
requests pending, a floor rise, the followed block outside the table with
senses counted, and an op on each of the five forwarded lines. The run fails
when a cover is not reached.

Every proof is unbounded. Three open jobs are needed to reach a slot that is
complete again while its previous codeword still waits for release, and
``enc_order`` with two open jobs passes with the dispatch guard for that case
removed, which ``enc_order3`` catches. Run times were measured on ab1978a on a
shared 8-core machine with a load average of about 11, once with
``FORMAL_JOBS=1`` (about 150 s for all proofs) and once as ``make formal``
runs them, four at a time and longest first (111 s for all proofs). Each
planted fault is a deliberate test bug, applied once by hand to a copy of the
RTL and never committed, and its proof failed on the property named. For the
encoder order and adaptation queue proofs, a bounded run of the same harness
on the faulty copy gave the counterexample. For ``adapt_credit`` the bounded
run left out the invariants and held still the inputs that its fault does
not need (for example no sweep, no member contexts and only converged
results), because the full run does not reach the needed depth in minutes.
``adapt_frame`` was measured on a77494b on the same shared machine (load
average 10 to 20), and ``adapt_queue`` and ``adapt_credit`` on 865a8bf (load
average about 5), alone and as ``make formal`` runs them with
``FORMAL_JOBS=2`` (106 s for all proofs).

.. list-table::
   :header-rows: 1
   :widths: 12 16 32 14 10 16

   * - Proof
     - Unit and size
     - Properties
     - Mode and engine
     - Run time
     - Fails on a planted fault
   * - ``fifo_flops4``
     - ``ks_fifo`` of flops, 4 entries of 2 bits
     - A followed entry leaves intact and in order, the fill matches the handshakes and the depth, ready only with room, valid only when filled, the head valid within a cycle and held while stalled
     - prove, ``abc pdr``
     - 1 s alone, 1 s four at a time
     - yes: read pointer without its wrap (``track_order_a``)
   * - ``fifo_ram4``
     - ``ks_fifo`` on a RAM, 4 entries of 2 bits
     - As ``fifo_flops4``
     - prove, ``abc pdr``
     - 1 s alone, 2 s four at a time
     - yes: skid register loaded from the input instead of the arriving word (``track_order_a``)
   * - ``fifo_ram5``
     - ``ks_fifo`` on a RAM, 5 entries of 2 bits
     - As ``fifo_flops4``
     - prove, ``abc pdr``
     - 1 s alone, 2 s four at a time
     - yes: bypass taken while a RAM read is in flight (``head_latency_a``)
   * - ``rr_arb2``
     - ``ks_rr_arb``, 2 requesters, as in the client build's column map fetch
     - As ``rr_arb3`` with a bound of 1 grant
     - prove, ``abc pdr``
     - below 1 s alone, 1 s four at a time
     - yes: grant always from the bottom (``wait_bound_a``)
   * - ``rr_arb3``
     - ``ks_rr_arb``, 3 requesters
     - A held request is granted after at most N - 1 = 2 grants to others, so within 2 cycles of waiting when every grant is taken
     - prove, ``abc pdr``
     - 1 s alone, 1 s four at a time
     - yes: pointer moved to the winner instead of past it (``wait_bound_a``)
   * - ``rr_arb4``
     - ``ks_rr_arb``, 4 requesters
     - As ``rr_arb3`` with a bound of 3 grants
     - prove, ``abc pdr``
     - below 1 s alone, 1 s four at a time
     - yes: grant always from the bottom (``wait_bound_a``)
   * - ``pool``
     - ``ks_staging_pool``, 4 slots, 4 contexts, 2 decoder readers
     - Every slot is exactly one of unused, on the free list or owned. A slot is granted only when unowned and freed only when owned. Each class count equals its owned slots, and the counts and the free count add up to the pool. A grant needs no more than the free slots and, with settled reserves, stays in its own reserve or in the unreserved slots
     - prove, ``smtbmc yices``, k-induction of depth 8
     - 2 s alone, 4 s four at a time
     - yes: free without the ownership check (``slot_freed_once_a``)
   * - ``intake``
     - ``ks_intake``, 4 host contexts, 1 member context
     - Every host context is exactly one of never used, on the recycle list or busy, and the recycle list holds nothing else. A member context is free or busy. A context is handed out only while free. Every accepted descriptor and member job is in flight, in an output register or taken, never lost or counted twice, and no output register is overwritten. A followed descriptor leaves as its own job or as a rejection with its tag
     - prove, ``smtbmc yices``, k-induction of depth 8
     - 2 s alone, 3 s four at a time
     - yes: rejection register overwritten while stalled (``rej_not_overwritten_a``), member contexts put on the host recycle list (``recycle_count_a``), wrong tag in a rejection (``track_reject_held_a``)
   * - ``soft_dec_read``
     - ``ks_soft_dec_read``, 32 lanes, Z up to 64, 2-entry edge FIFO
     - No APP word is read while its write-back is due, except in the cycle of that write-back, which the bypass serves. No decision word of a syndrome pair is read while due. The ``pending_q`` bit of a word is set exactly while its write-back is due, and the credits never exceed the FIFO
     - prove, ``smtbmc yices``, k-induction of depth 8
     - 6 s alone, 14 s four at a time
     - yes: hazard check without the pending bit of the read word (``app_read_after_write_a``)
   * - ``fifo_flops2``
     - ``ks_fifo`` of flops, 2 entries of 2 bits
     - As ``fifo_flops4``
     - prove, ``abc pdr``
     - below 1 s alone, 1 s four at a time
     - not tried
   * - ``fifo_flops3``
     - ``ks_fifo`` of flops, 3 entries of 2 bits
     - As ``fifo_flops4``
     - prove, ``abc pdr``
     - 1 s alone, 1 s four at a time
     - not tried
   * - ``enc_buf``
     - ``ks_enc_buf``, 1-bit beats, slots of 4 beats, 3 jobs open
     - Each slot is owned exactly while it is not free, and the two owners differ. A payload beat starts only a free slot and continues only the slot its job owns. A parity beat goes only to the slot owned by the oldest job whose payload is whole. Only a complete slot is read or released, and only within its plane. The codeword in the slot read next is the oldest job's, with its length
     - prove, ``abc pdr``
     - 17 s alone, 71 s four at a time
     - yes: first payload beat into a slot that is not free (``start_free_slot_a``)
   * - ``enc_order``
     - ``ks_enc_out`` and ``ks_enc_cpl``, 1-bit beats, 2 jobs open
     - Completions leave in job order, with DESC_ERROR, READ_ERROR or OK as each job's own, and each finish meets its job at the head of the completion order. Requests leave in order and never for a failed read. Each plane follows its request and has its job's length. The output stage dispatches the codeword of its own job, reads and releases only complete slots that it dispatched, and holds no more request credits than slots. The invariants place every open job in the model queues, the slots and the queues of both stages
     - prove, ``smtbmc bitwuzla``, k-induction of depth 4
     - 3 s alone, 6 s four at a time
     - yes: failed job finished ahead of the plane before it (``finish_in_turn_a``)
   * - ``enc_order3``
     - As ``enc_order``, 3 jobs open
     - As ``enc_order``
     - prove, ``smtbmc bitwuzla``, k-induction of depth 4
     - 5 s alone, 9 s four at a time
     - yes: complete slot dispatched twice (``dispatch_owner_a``)
   * - ``health_table``
     - ``ks_health_table``, 2 sets of 4 ways, 16-entry refresh queue
     - Every raised request is sent once, waits in the queue, is pending, is counted lost or was dropped by an erase of its entry, and the pending count equals the pending entries. The followed block's count, or its set's floor while it is outside the table, is never below its senses since its erase, the last clear or reset. The update stage sees every earlier commit on its set
     - prove, ``smtbmc bitwuzla``, k-induction of depth 4
     - 28 s alone, 60 s four at a time
     - yes: floor kept on an eviction (``count_bound_a``, 25 cycles from reset), raised requests never queued (``requests_kept_a``, 21 cycles)
   * - ``health_table_cover``
     - As ``health_table``
     - The covers listed above, all reached within 42 cycles of reset
     - cover, ``smtbmc bitwuzla``, 50 cycles
     - 67 s alone, 110 s four at a time
     - not applicable
   * - ``health_queue``
     - ``ks_fifo`` of flops, 16 entries of 2 bits
     - The fill matches the handshakes and the depth, ready only with room, valid only when filled
     - prove, ``abc pdr``
     - 1 s alone, 1 s four at a time
     - not tried
   * - ``adapt_queue``
     - ``ks_adapt_queue``, 4 entries, contexts 0 to 7
     - Every counted frame is dropped once, in the cycle that ``drop_o`` reports it, or added once, in verdict order and with its own key. A passed frame is offered until it is taken or flushed. ``room_o`` and ``queued_o`` follow the entries held, and ``room_o`` is high in the cycle after a verdict or an add frees an entry. A verdict that came two cycles after its frame's last payload beat is matched only once the frame's counts are in
     - prove, ``smtbmc bitwuzla``, k-induction of depth 4
     - 19 s alone, 18 s two at a time
     - yes: a passed verdict of a dropped entry added (``add_passed_a``, ``add_key_a``), an entry already dropped counted again at a flush or at its failed verdict (``drops_exact_a``), the room registered from the old fill (``room_a``), an entry added in its match cycle also queued for a later add (``add_passed_a``)
   * - ``adapt_frame``
     - ``ks_adapt_frame``, contexts 0 to 3 with 2 host contexts, Z up to 4 (three index rows)
     - ``credit_o`` is the registered value of "not counted or ``room_i``", so it is high in the cycle after ``room_i`` and while the frame is not counted. The open, the beats, the payload bits of each beat and ``drop_o`` follow the tap handshakes and the counting rules. A counted frame ends once, by a drop before its first beat or by its last beat after one open, and a frame that is not counted leaves no event. The index buffer is never written while it is read, and is read only within its rows
     - prove, ``abc pdr``
     - 1 s alone, 2 s two at a time
     - yes: credit registered from the old counted bit (``credit_a``), sweep ignored at dispatch (``credit_uncounted_a``), every beat opening an entry (``open_a``, ``frame_events_a``), open raised in a flush cycle (``frame_end_a``), failed result not dropped (``drop_a``), key from profile 0's group (``open_fields_a``), payload bits off by seven (``beat_bits_a``), index read while loading (``index_exclusive_a``), beat number restarting at 3 (``index_row_a``), credit held low in beat cycles (``credit_room_a``)
   * - ``adapt_credit``
     - ``ks_adapt_frame``, ``ks_adapt_count`` and ``ks_adapt_queue``, contexts 0 to 5 with 5 host contexts, Z up to 2
     - Every open finds a free entry. Each counted frame is dropped once, in the frame tracker or in the queue, and only passed frames are added. ``credit_o`` is high two cycles after an entry is freed. No verdict of a context is on its way when a frame of that context opens an entry, and a verdict whose context holds a waiting entry is matched once the frame's counts are in
     - prove, ``smtbmc bitwuzla``, k-induction of depth 4
     - 11 s alone, 16 s two at a time
     - yes: room registered from the old fill (``open_free_a``), room one cycle late after a free (``credit_freed_a``), opened frame dropped again by the frame tracker at a flush (``drops_a``), dropped entry counted again at a flush (``drops_a``), passed verdict of a dropped entry added (``add_passed_a``). With the three verdict stages: credit taken from the room of two cycles (``credit_freed_a``), room held high for a cycle after the queue fills (``open_free_a``), verdict matched a stage early (``drops_a``, ``match_counted_a``)

Mutants
-------

The mutant table, ``dv/mutants/mutants.tsv``, lists deliberate test bugs. Each
row is a one-line fault in the RTL, given as the line's old and new text, with
the test that must catch it. ``dv/mutants/draw.py`` drew the lines once with
``shuf`` from a fixed seed across the units, half of them in control logic, and
picked each fault from the operators in ``dv/mutants/operators.tsv``. The table
was committed before any run. A row leaves it only if it does not build or its
line is gone, and later draws only add rows. A row's test may be re-pointed
after a check run.

A draw takes only lines that both the simulations of the mutant run and
synthesis compile. Lines inside ``ifndef KS_ASSERT_OFF``, ``ifdef FORMAL``
and ``ifndef SYNTHESIS`` blocks are left out. So is checker code wherever it
stands: the assertion, cover and proof macros to their closing parenthesis,
every line with an ``assert``, ``assume``, ``cover`` or ``restrict``
statement together with its action block, property and sequence blocks, and
lines that call a simulation-only system task such as ``$error``. Blank
lines, comments and any line that holds part of a block comment are never
drawn. Row m38 was drawn before checker blocks were left out and stays in the
table. To see which lines of a file a draw can take, and
which lines its blocks keep out, run the draw script with ``--candidates``. It
writes nothing:

.. code-block:: sh

   python3 dv/mutants/draw.py --candidates rtl/enc/ks_enc_out.sv

Running the mutants
~~~~~~~~~~~~~~~~~~~

``make mutants`` runs every row of the units listed in
``dv/mutants/ci_units.txt``. It copies the tree into the build folder and
applies each row to a copy of its own, so the product is never changed. Every
test named in the table first runs once on the unmutated copy, and a row whose
test fails there counts as failed. The rows then run in parallel, one a core,
the top-level rows first. Each row is built and run on the smallest testbench
that catches it. The objects of unchanged files are reused through ccache, so
a top-level row rebuilds in about half a minute on an idle machine. A fault
that lets Verilator remove a signal changes the header of every generated file
and rebuilds nearly all of them, so top-level builds get half the cores.

A row is killed when its test fails on a check, an assertion or the
testbench's cycle watchdog. A build error, a run that ends without a check
message and the wall-clock limit of 600 s are no kill, and each fails the row.
A waived row is reported with its reason from ``dv/mutants/waived.txt`` and is
not counted as passed. The run prints a line for every row as it finishes,
then a table of all rows, and fails unless every row is killed or waived.

You can run named rows alone, whether or not their unit is admitted, and set
the number of cores:

.. code-block:: sh

   dv/mutants/run.sh build/mutants m04 m17
   MUTANT_CORES=4 make mutants

.. list-table::
   :header-rows: 1

   * - Suite
     - Testbench
     - Build
   * - ``lib``
     - ``dv/lib/ks_lib_tb.sv`` (``ram_macro`` on ``dv/lib/ks_ram_tb.sv`` with the ASAP7 macro models)
     - Testbench defaults
   * - ``hard_dec``
     - ``dv/hard_dec/tb_hard_dec.sv``
     - 256 lanes
   * - ``soft_dec``
     - ``dv/soft_dec/tb_soft_dec.sv``
     - 32 lanes, ``MAX_Z`` = 128
   * - ``tracker``
     - ``dv/tracker/tb_tracker.sv``
     - Testbench defaults
   * - ``stripe``
     - ``dv/stripe/tb_stripe.sv``
     - Client sizes
   * - ``member_path``
     - ``dv/stripe/tb_member_path.sv``, the intake, post-decode check and stripe rebuild together
     - Testbench defaults
   * - ``profile``
     - ``dv/profile/tb_profile.sv``
     - ``MAX_Z`` = 256
   * - ``staging``
     - ``dv/staging/tb_staging.sv``
     - 272 slots, 264 contexts
   * - ``regs``
     - ``dv/regs/tb_regs_header.sv`` (test ``header``)
     - Enterprise parameters
   * - ``timer``
     - ``dv/recovery/tb_recovery_timer.sv``
     - 6 contexts
   * - ``enc``
     - ``dv/enc/tb_enc.sv``
     - ``MAX_Z`` = 256, 128 dies
   * - ``enc_core``
     - ``dv/enc/tb_enc_core.sv``
     - ``MAX_Z`` = 256
   * - ``health``
     - ``dv/health/tb_health.sv``, run at both sizes, and a row is killed when either run fails
     - 1,024 sets, then 256 sets
   * - ``adapt``
     - ``dv/adapt/tb_adapt.sv``, at the enterprise size only
     - ``HOST_CTX`` = 256, ``MAX_Z`` = 256
   * - ``top``
     - ``dv/top/tb_top.sv``
     - Enterprise build

The seeds are those of each suite's own run script. The encoder unit
testbench counts its seeds from 600 in the order of its test list, as its run
script does. The health monitor testbench gives the n-th test of its list the
seed 3 + 10n at 1,024 sets and 5 + 10n at 256 sets, also as its run script
does. The adaptation unit testbench gives the n-th test of its list
the seed 7 + 10n at the enterprise size, as its run script does, and a row
stops at the testbench's own limit of 3,000,000 cycles. A top-level row stops at three times its test's unmutated cycle count,
plus 200,000 cycles. A health row stops, at each size, at three times the
cycle stamp of the last line its test printed unmutated, plus 20,000 cycles,
because the health testbench simulates only about 1,000 cycles a second and
its own limit would end at the wall clock.

The read timeout sweep testbench, ``dv/recovery/tb_recovery_timer.sv``, was
added to kill m09 and runs from ``dv/recovery/run.sh``. Its ``basic`` test
arms and ends reads on every context and checks each expiry against the
window of the specification (Reset and read timeout), and that a timeout of
zero turns the sweep off. Its ``reset`` test resets the sweep with every context armed and
expects no expiry until a context is armed again, because reset discards every
read. A repeat of an expiry within 2 x ``NUM_CTX`` + 8 cycles of its disarm is
allowed, because the recovery core drops it by its sequence number.

Moved lines
~~~~~~~~~~~

A row's old text must be exactly at its line, or the row fails as
``line moved``. After a change to the RTL, run the re-point check:

.. code-block:: sh

   python3 dv/mutants/draw.py --repoint
   python3 dv/mutants/draw.py --repoint --write
   python3 dv/mutants/draw.py --repoint --in m33=FILE

It prints ``ok`` for every row still in place, the new line of a row whose old
text is now on exactly one line of its file, and ``gone`` or ``ambiguous``
otherwise. A gone row also names any other file of its unit that holds the old
text. With ``--write`` it changes the line of every row that was found exactly
once, and with ``--in`` it looks for a row in another file, for a line moved
to a new file. The check exits non-zero while a row is gone or ambiguous. A
gone row stays in the table until it is removed with a note in the README.

Results
~~~~~~~

Every row below is a deliberate test bug, applied only to a copy of the tree.
A first full run, ``MUTANT_CORES=3 make mutants`` from an empty build folder
on a machine shared with other builds (load average 14 to 27 on 8 cores), took
1,481 s, of which 729 s were the unmutated builds and tests. It killed 33 rows
and reported m24 as waived. m16 and m23 took about 350 s each to build there,
because each of their faults removes a signal and the top was rebuilt on two
cores. After that run m33 and m35 left the table. The clean-clone run of
``.ci/run`` on ba67bc8, with five cores beside a layout, killed all 31
other rows and reported m24 as waived, with ``make mutants`` taking 676 s. The
run time of ``make mutants`` on 8 idle cores was not measured.

The four encoder rows m37 to m40 were drawn later with ``draw.py --add 4
--units enc`` and run alone with ``dv/mutants/run.sh build/mutants m37 m38 m39
m40`` on 4 cores (85 s). Each row's test is the shortest test of its suite that
kills it, found by running the row against every test of the suite. A full
``MUTANT_CORES=4 make mutants`` on b35dd5b, without ccache and beside other
builds (load average about 7 on 8 cores), killed 34 rows and reported m24 and
m38 as waived in 806 s, of which 224 s were the unmutated builds and tests.

The three health monitor rows m41 to m43 were drawn on the health RTL of
e67b6e7 with ``python3 dv/mutants/draw.py --add 3 --units health``, from the
script's fixed seed (the ``shuf`` random source made from the string
``kingsnake-ldpc mutants``), and committed before any run. They were then run
alone with ``MUTANT_CORES=2 dv/mutants/run.sh build/mutants m41 m42 m43``, which
killed all three in 347 s, of which 296 s were the unmutated build of both
sizes and its tests. m41 and m43 end on the testbench's drain limit, with
requests that the reference model expects still missing, and m42 fails the
table's check that no event enters the pipeline before the sweep after reset
ends. Each row's test is the one that the draw picked.

The three adaptation unit rows m44 to m46 were drawn on the adaptation RTL of
628e1cd with ``python3 dv/mutants/draw.py --add 3 --units adapt``, from the
same fixed seed, and committed before any run. m44 and m46 are in the update
engine and m45 in the frame tracker. They were run alone with
``MUTANT_CORES=2 dv/mutants/run.sh build/mutants m44 m45 m46``, which killed
all three in 312 s, of which 148 s were the unmutated build and its test.
m44 offers the set write of profile 15 where the reference model expects the
lowest member profile, and m45 counts a frame that the reference model skips,
so the queue status differs. m46 never starts the update engine, and the
unit's own assertion that its update status follows the engine fails. A
build of m46 with ``KS_ASSERT_OFF`` fails the same test on the testbench's
check of the set write port (no write where the reference model expects one),
so the kill does not rest on the design's assertions alone. Each
row's test is the one that the draw picked, ``adapt:random``.

The adaptation integration moved the lines of seven older rows, so m01, m24
and m28 were re-pointed to the register file and m02, m16, m18 and m26 to the
profile with ``python3 dv/mutants/draw.py --repoint --write``. The top-level
build of the mutant run also gained the adaptation model and agent of the
top-level testbench. Run again with ``MUTANT_CORES=2 dv/mutants/run.sh
build/mutants m01 m02 m24 m28``, m01, m02 and m28 were killed and m24
survived, as before. ``MUTANT_CORES=2 dv/mutants/run.sh build/mutants_top m16
m18 m26`` killed all three in 860 s, of which 421 s were the unmutated top
build and tests. m18 and m26 fail the top-level register checks and m16 a
read that the reference model does not expect. The soft decoder rows m31 and m34, whose
testbench gained the payload credit, were killed again with
``MUTANT_CORES=1 dv/mutants/run.sh build/mutants m31 m34``. A full ``make
mutants`` on this RTL was not run.

A full ``MUTANT_CORES=1 make mutants`` on the health integration (this branch
merged with the top-level integration and its tests, the table re-pointed to
the moved register and post-decode lines) killed 37 of the 39 rows and
reported m24 and m38 as waived in 2,570 s on one core, of which 523 s were the
unmutated builds and tests. Its ccache had been filled by an earlier run that
was stopped, so the unmutated builds were faster than from an empty build
folder, where they took 771 s on two cores. A run on two or more cores from an
empty build folder was not made.

m24 and m38 are the two waivers. m24 resets the read data register to all ones
instead of zero, so PRDATA differs only while PREADY is low, in reset and in
the first cycle after it. APB4 leaves PRDATA undefined there and the specification gives
it no value, so no test can expect one. An eqy run on ``ks_regs`` at its
default parameters leaves the partition of this register unproved, because its
reset value differs, so the row is not claimed equivalent.

m38 changes the reset value of ``length_q`` in ``ks_enc_out``, state of the
plane length check inside ``ifndef KS_ASSERT_OFF``. Synthesis never reads the
line, and the check reads only entries that a request wrote after reset, so no
test can see the change. It survives every encoder unit test. An eqy run of
``ks_enc_out`` against the mutated copy, read as synthesis reads it, proved
the two equivalent.

.. list-table:: Deliberate test bugs of the mutant table and their results
   :header-rows: 1

   * - Row
     - Unit
     - File
     - Operator
     - Class
     - Test
     - Result
   * - m01
     - regs
     - ``ks_regs.sv``
     - stuck
     - datapath
     - ``regs:header``
     - Killed by a check
   * - m02
     - profile
     - ``ks_profile.sv``
     - stuck
     - control
     - ``profile:list``
     - Killed by a check
   * - m03
     - hard_dec
     - ``ks_hard_dec_load.sv``
     - add-sub
     - datapath
     - ``hard_dec:random``
     - Killed by the cycle watchdog
   * - m04
     - postdec
     - ``ks_postdec_write.sv``
     - invert-if
     - control
     - ``member_path:member_path``
     - Killed by a check
   * - m05
     - lib
     - ``ks_ram_1r1w.sv``
     - stuck
     - datapath
     - ``lib:ram_macro``
     - Killed by a check
   * - m07
     - postdec
     - ``ks_postdec.sv``
     - stuck
     - control
     - ``member_path:member_path``
     - Killed by a check
   * - m08
     - staging
     - ``ks_staging_pool.sv``
     - and-or
     - control
     - ``staging:pressure``
     - Killed by a check
   * - m09
     - recovery
     - ``ks_recovery_timer.sv``
     - stuck
     - control
     - ``timer:reset``
     - Killed by a check
   * - m10
     - hard_dec
     - ``ks_hard_dec_core.sv``
     - invert-if
     - control
     - ``hard_dec:random``
     - Killed by a check
   * - m11
     - hard_dec
     - ``ks_hard_dec_load.sv``
     - ternary
     - datapath
     - ``hard_dec:random``
     - Killed by a check
   * - m12
     - hard_dec
     - ``ks_hard_dec_map.sv``
     - stuck
     - datapath
     - ``hard_dec:random``
     - Killed by a check
   * - m13
     - intake
     - ``ks_intake.sv``
     - stuck
     - datapath
     - ``member_path:member_path``
     - Killed by a check
   * - m14
     - hard_dec
     - ``ks_hard_dec_core.sv``
     - stuck
     - control
     - ``hard_dec:random``
     - Killed by the cycle watchdog
   * - m15
     - lib
     - ``ks_popcount.sv``
     - stuck
     - datapath
     - ``lib:lib``
     - Killed by a check
   * - m16
     - profile
     - ``ks_profile.sv``
     - stuck
     - datapath
     - ``top:correctable``
     - Killed by a check
   * - m17
     - recovery
     - ``ks_recovery_core.sv``
     - stuck
     - datapath
     - ``top:miscorrect``
     - Killed by a check
   * - m18
     - profile
     - ``ks_profile.sv``
     - stuck
     - datapath
     - ``top:regs``
     - Killed by a check
   * - m19
     - profile
     - ``ks_profile_fetch.sv``
     - invert-if
     - control
     - ``top:prof_load``
     - Killed by a check
   * - m20
     - postdec
     - ``ks_postdec_cpl.sv``
     - eq-ne
     - control
     - ``member_path:member_path``
     - Killed by the cycle watchdog
   * - m21
     - lib
     - ``ks_crc32.sv``
     - invert-if
     - control
     - ``lib:lib``
     - Killed by a check
   * - m22
     - staging
     - ``ks_staging_input.sv``
     - stuck
     - datapath
     - ``staging:hard``
     - Killed by a check
   * - m23
     - profile
     - ``ks_profile_fetch.sv``
     - stuck
     - control
     - ``top:prof_load``
     - Killed by a check
   * - m24
     - regs
     - ``ks_regs.sv``
     - stuck
     - datapath
     - ``regs:header``
     - Survived, waived
   * - m25
     - postdec
     - ``ks_postdec_cpl.sv``
     - and-or
     - control
     - ``top:cpl_backpressure``
     - Killed by a check
   * - m26
     - profile
     - ``ks_profile.sv``
     - stuck
     - datapath
     - ``top:prof_load``
     - Killed by a check
   * - m27
     - hard_dec
     - ``ks_hard_dec_weight.sv``
     - invert-if
     - control
     - ``hard_dec:random``
     - Killed by a check
   * - m28
     - regs
     - ``ks_regs.sv``
     - stuck
     - datapath
     - ``regs:header``
     - Killed by a check
   * - m29
     - lib
     - ``ks_fifo.sv``
     - drop-not
     - control
     - ``lib:lib``
     - Killed by a check
   * - m30
     - postdec
     - ``ks_postdec.sv``
     - stuck
     - datapath
     - ``member_path:member_path``
     - Killed by a check
   * - m31
     - soft_dec
     - ``ks_soft_dec_write.sv``
     - drop-not
     - control
     - ``soft_dec:mixed``
     - Killed by a check
   * - m33
     - stripe
     - ``ks_stripe.sv``
     - add-sub
     - control
     - ``stripe:random``
     - Left the table after that run: its line is gone, because the member logic moved to ``ks_stripe_members.sv`` and reads the job from a port
   * - m34
     - soft_dec
     - ``ks_soft_dec_load.sv``
     - stuck
     - datapath
     - ``soft_dec:strobes``
     - Killed by a check
   * - m35
     - tracker
     - ``ks_tracker.sv``
     - stuck
     - control
     - ``tracker:random``
     - Left the table after that run: its line is gone, because the tracker's ready outputs are now registered
   * - m36
     - stripe
     - ``ks_stripe_members.sv``
     - eq-ne
     - datapath
     - ``stripe:random``
     - Killed by a check
   * - m37
     - enc
     - ``ks_enc_solve.sv``
     - stuck
     - datapath
     - ``enc_core:reload``
     - Killed by a check
   * - m38
     - enc
     - ``ks_enc_out.sv``
     - stuck
     - datapath
     - ``enc:random``
     - Survived, waived (proved equivalent by eqy)
   * - m39
     - enc
     - ``ks_enc_intake.sv``
     - add-sub
     - control
     - ``enc:reload``
     - Killed by an assertion
   * - m40
     - enc
     - ``ks_enc_core.sv``
     - and-or
     - control
     - ``enc_core:reload``
     - Killed by an assertion
   * - m41
     - health
     - ``ks_health_way_select.sv``
     - invert-if
     - datapath
     - ``health:many_sets``
     - Killed by the cycle watchdog
   * - m42
     - health
     - ``ks_health_events.sv``
     - stuck
     - control
     - ``health:arbiter``
     - Killed by an assertion
   * - m43
     - health
     - ``ks_health_way_select.sv``
     - drop-term
     - control
     - ``health:many_sets``
     - Killed by the cycle watchdog
   * - m44
     - adapt
     - ``ks_adapt_update.sv``
     - stuck
     - datapath
     - ``adapt:random``
     - Killed by a check
   * - m45
     - adapt
     - ``ks_adapt_frame.sv``
     - stuck
     - control
     - ``adapt:random``
     - Killed by a check
   * - m46
     - adapt
     - ``ks_adapt_update.sv``
     - stuck
     - control
     - ``adapt:random``
     - Killed by a check

Gate-level check
----------------

``make gate`` checks the reset from X and runs top-level tests on the
synthesized netlist of the whole top.
The client build is 704,980 cells after synthesis (``make syn-client``), which
is too large to simulate at gate level in a practical time, so the check uses a
reduced build (``dv/gate/ks_ldpc_gate.sv``). It instantiates ``ks_ldpc`` with
the parameters below and has the same ports as the two shipped builds.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Reduced build
     - Client build
   * - ``MAX_Z``
     - 64
     - 128
   * - ``NUM_HARD_DEC``
     - 1
     - 1
   * - ``SOFT_LANES``
     - 32
     - 32
   * - ``HOST_CTX``
     - 16
     - 64
   * - ``MEMBER_CTX``
     - 4
     - 4
   * - ``NUM_SLOTS``
     - 32
     - 80
   * - ``NUM_DIES``
     - 16
     - 32
   * - ``HEALTH_SETS``
     - 16
     - 256

The soft decoder cannot go below 32 lanes, because its shifters need at least
two words of 16 lanes. The reduced build is synthesized by the OpenROAD flow
scripts with the settings of ``syn/flow/config.mk`` (ASAP7, RVT cells at the
slow corner, RAMs over 4,096 bits in ``fakeram7`` and ``fakeregfile``
macros). Yosys then writes the flat netlist without attributes to
``build/gate/ks_ldpc_gate.v``. The flow skips synthesis when no source is newer
than its netlist. Both simulations use the macro models in
``syn/asap7/models``, whose contents start unknown.

The Icarus run uses the flow's ASAP7 cell models (``*RVT*.v`` and ``empty.v``
in ``platforms/asap7/verilog/stdcell``), which carry X through every gate and
flop. For Verilator, Yosys first replaces each cell of the netlist by the
function in its Liberty file and flattens the result
(``build/gate/ks_ldpc_gate_flat.v``). Verilator had not finished elaborating
the half million cell model instances after 8 minutes, and in its two-state
simulation the Liberty functions and the cell models give the same values.

.. list-table::
   :header-rows: 1

   * - Check
     - Simulator
     - What it checks
   * - Reset from X (``dv/gate/tb_gate_x.sv``)
     - Icarus Verilog 13
     - Every flop and macro word starts at X, and at least one control output must be X before reset. Inputs are held idle and known (valids low, readies high, data zero). ``rst_ni`` is low for 8 cycles and then released. From the third cycle of reset to 200 cycles after its release, every control output must be 0 or 1 at every falling clock edge: ``desc_ready_o``, ``cpl_valid_o``, ``pready_o``, ``pslverr_o``, ``awvalid_o``, ``wvalid_o``, ``bready_o``, ``freq_valid_o``, ``fd_tready_o``, ``irq_o``, the program path's ``pdesc_ready_o``, ``pcpl_valid_o``, ``arvalid_o``, ``rready_o``, ``preq_valid_o`` and ``pd_tvalid_o``, and the refresh port's ``refresh_valid_o``
   * - ``clean`` and ``health_disturb`` top-level tests
     - Verilator, random initial state
     - ``tb_top`` built with ``KS_GATE`` against the flattened netlist, which leaves out every testbench monitor that reads a wire inside the block. Each test runs on its seed of ``dv/top/run.sh`` (103 and 213), and every test runs even after one fails. Profile 0 is ``mixed_z64`` (Z = 64) and profile 1 is ``z32``. In ``clean``, 24 clean reads must complete OK with 0 iterations, with the payloads written and checked by the scoreboard, and the block must be idle at the end. ``health_disturb`` checks a READ_DISTURB request at the refresh port, as in the top-level table, and the health model checks every request. The cycle watchdog stops each run at 50,000 cycles. ``GATE_TESTS`` takes another list of tests and seeds (``clean:103 health_disturb:213``)

The run fails when a tool, a cell model, a macro model or the netlist is
missing, when a macro in the netlist has no model, or when synthesis or either
check fails. The enterprise and client netlists themselves are not simulated,
and no other top-level test runs at gate level.

These figures come from one ``make gate`` run on 8fdd630, on two cores of a
loaded machine. Its netlist was synthesized just before by
``dv/gate/synth.sh`` from the same RTL and wrapper (those of cdc536a), so the
run reused it. The synthesis time is the flow's own Yosys time, and synthesis
peaked at 2.5 GB. The peak of the Verilator build was not measured.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of the reduced build
     - 665,298 cells (96,052 flops) and 212 macros
     - 19 minutes
   * - Reset from X (Icarus)
     - Passed. Every control output, those of the program and refresh ports included, is X before reset and known from the first checked cycle of reset on
     - 2.6 minutes with the build
   * - Liberty functions in place of the cells (Yosys)
     - Done
     - 3.2 minutes
   * - ``clean`` on the netlist (Verilator)
     - Passed. 24 of 24 OK in 5,415 cycles
     - 12.6 minutes to build, 28 seconds to run
   * - ``health_disturb`` on the netlist (Verilator)
     - Passed. One READ_DISTURB request for die 6, block 0x159, page type 1 with a count of 8, and 12 of 12 reads OK in 5,855 cycles
     - 21 seconds to run

With the netlist reused, ``make gate`` took 19 minutes. On the netlist of
d21f18a, a copy of the flattened netlist with bit 255 of ``wdata_o`` tied to
0, a deliberate test bug that is not kept, failed ``clean`` with 32
scoreboard errors. A copy of the reduced build's wrapper that adds 1 to the
count of every refresh request failed ``health_disturb`` in an RTL run of the
``KS_GATE`` testbench (count 9, expected 8), in the test's own check and in
the health model's.
