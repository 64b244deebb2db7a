Design review
=============

The plan of the block was reviewed before design work started, by reviewers
who had only the requirements and the plan. They worked concrete cases through
it and reported only faults they could show with a failing case. A second
reading of the plan added cases 14 to 16, and the review of the program path
added cases E1 to E4. Case E5 came from the specification of the program path,
after that review. The reviews of the media health monitor and of the LLR
adaptation added cases H1 to H7 and A1 to A5. The table gives each case, its severity, what the design
does about it and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - With more jobs than free slots, a job that cannot get a slot blocks the sequencer pipeline, and the read-done events behind it never run, so no slot is freed.
     - high
     - Staging queues unmet reservations in order per class and answers with a grant event later. No event waits inside the sequencer pipeline.
     - Top-level ``slot_pressure``
   * - 2
     - With two recovery places per die, jobs waiting for the stripe unit hold both places of a die while a member of the active stripe on that die needs one.
     - high
     - A context leaves the per-die count when it reaches stripe rebuild, and member contexts are outside the count.
     - Top-level ``stripe_fairness`` (RECOVERY_PER_DIE at 1, a member on a die whose place is taken) and ``fairness``
   * - 3
     - A decoder with one column map keyed by profile number decodes a frame against the wrong matrix when a Z = 32 frame loads during a Z = 256 decode, or after a reload under the same number.
     - high
     - One column map copy and one syndrome bank per frame set, each copy tagged with profile and load generation and refetched on a mismatch.
     - Hard decoder ``mixed`` and ``reload``, top-level ``mixed_z`` and ``reload``
   * - 4
     - An erased page, a flash error or a discarded read is never loaded by a decoder, so its slot stays owned and the pool drains.
     - high
     - Every path that ends a read without a decoder load releases its slots.
     - Top-level ``erased_run`` (erased pages, error beats, short and long planes). It makes no discarded member read. ``stripe_reload`` stops members with reads outstanding and ends by checking that every slot is free
   * - 5
     - Reserving member contexts out of 256 leaves the host fewer than 256 jobs in flight.
     - medium
     - 256 host contexts plus 8 member contexts (64 plus 4 in the client build).
     - Top-level ``max_inflight``
   * - 6
     - A read issued before a reset returns after it and fills a new job on the same context, and a write burst cut by reset misaligns a slave that was not reset.
     - high
     - The channel sequencers' read queue and the AXI write path are in the block's reset domain. The read tag carries a sequence number, and beats of any other read are dropped.
     - Top-level ``reset_mid``
   * - 7
     - A short plane ends a soft read as FLASH_ERROR while its later planes still arrive, and they are counted into the next job on the context. A stripe job ends while member reads drain, so its profile can be reopened under live member decodes.
     - high
     - A job with a failed read ends only after every plane or the error beat has arrived, or at the read timeout. Each member context holds its own profile use until it drains.
     - Top-level ``flash_error``, ``wrong_length``, ``rec_flash_errors`` (soft and recovery reads with the context reused at once), ``stripe_two_fail`` and ``stripe_reload``
   * - 8
     - A seven-strobe soft read is loaded after the strobe count and LLR table were changed for three strobes, so its indices are looked up in the wrong table.
     - medium
     - The strobe count is stored with the read and used for assembly and lookup, and the LLR table has entries per strobe count.
     - Top-level ``soft_settings``
   * - 9
     - With one channel array and one current-bit array a decoder cannot overlap load and unload with decoding, and reaches only 7.3 GB/s.
     - high
     - Two frame sets of four 152 x 256 arrays and a second syndrome bank per decoder.
     - Hard decoder ``throughput``, top-level ``throughput``
   * - 10
     - 128 slots held through a 75 us tR support 1.62 M frames a second, short of 2.01 M.
     - high
     - 272 slots in the enterprise build and 80 in the client build.
     - Top-level ``throughput``
   * - 11
     - A seven-strobe beat needs three reads and three writes in one bank with four banks, so the input cannot take a beat a cycle beside decoder loads.
     - medium
     - Eight banks, bit-plane b of beat r in bank (r + b) mod 8, write-back three beats behind the read. A write-back that shares a bank with the next beat's reads is held one cycle, and the banks take two write-backs a cycle.
     - Staging ``rate`` (a beat a cycle for one seven-strobe plane, with and without every decoder loading), staging ``bank_rate`` (at least half a beat a cycle when every strobe beat reads the banks of the write-backs ahead of it) and top-level ``soft_rate``
   * - 12
     - A read budget of 12 split as one first read, one history read, eight retries and one soft read leaves too few valley reads.
     - medium
     - The retry step stops while VALLEY_MIN + 1 reads are left.
     - Top-level ``recovery_bound`` and ``valley_edges``. On seeds 241 and 341 (``recovery_bound_2`` and ``recovery_bound_3``, listed as known failing) every job stays within 12 reads, but some end UNCORRECTABLE
   * - 13
     - A channel that forwards whole planes at NAND bus speed holds the stream for 1,292 cycles a plane and carries only 0.33 M planes a second.
     - medium
     - Planes of different reads interleave beat by beat, and staging keeps a write pointer per context.
     - Every top-level test, because the channel model interleaves the beats of all open reads, hard and soft
   * - 14
     - A read timeout ends job A and frees its context. Job B takes the context, and A's late plane matches B's read tag, decodes with a valid CRC and completes B with A's data.
     - high
     - The context of a job that ended with a read outstanding stays off the free list until the read's last plane or error beat arrives. ``STATUS`` counts held contexts, and reset clears them. The sequence number also carries on across jobs.
     - Top-level ``timeout``
   * - 15
     - A job that names a stripe ends FLASH_ERROR on a flash error or timeout, although the other members could rebuild its payload.
     - high
     - With a stripe, a flash error or timeout on any of the job's reads goes to stripe rebuild. FLASH_ERROR is reported only without a stripe.
     - Top-level ``stripe_own_die`` (error beat and timeout on the job's own read)
   * - 16
     - Interleaved soft reads and planes of one to three beats make a strobe beat read a count before an earlier strobe's write-back lands, so strobe counts are lost.
     - medium
     - Each strobe beat is compared with the pending write-backs. The input stalls on a bank conflict and until the write-back lands on a match of slot and row.
     - Staging ``conflict`` and ``soft``, top-level ``soft_interleave``
   * - E1
     - A data part ends on a beat boundary (Z = 144, ``kb`` = 130, 2,336 bytes in exactly 73 beats) or is empty (Z = 32, ``kb`` = 1, ``mb`` = 3). Only 73 beats are fetched, so the CRC and the tail of the last column sit in a beat that never comes. Encoding waits forever, every later program completion waits behind it and the profile use is never released.
     - high
     - The encoder fetches ceil((K / 8 - 4) / 32) beats and makes the payload's last beat itself when the data part does not reach it. An empty data part issues no read and is encoded as an all-zero payload, whose CRC-32 is 0.
     - Top-level ``program_boundary`` (both profiles, each followed by more program jobs and an OPEN of the profile)
   * - E2
     - A program request leaves as soon as encoding starts. A later beat of the codeword returns SLVERR, nothing of the codeword is sent, and the channel sequencer pairs request n with plane n + 1, so every later codeword lands in the wrong row.
     - medium
     - A request leaves only once its codeword is complete and every R beat of it returned OKAY.
     - Top-level ``program_read_error`` (no request for a failed codeword, and every later program read back from its own address)
   * - E3
     - With one column-map copy, alternating two Z = 256 profiles refetches up to 152 map beats for every job, about 300 cycles a codeword against 211.
     - medium
     - Two map copies tagged with profile and generation, fetched when a job arrives. The shifts a and b and the row r travel with each job.
     - Top-level ``program_interleave`` (two profiles in turn) and ``program_throughput`` (also on two profiles in turn)
   * - E4
     - The AXI read budget of the plan was given as 66 % at the plan rate, where 140 beats in about 160 cycles are 88 %. The program data stream runs at 95 %, so it has little slack for backpressure.
     - low
     - The budget rows were corrected, a row for the program data stream was added, and the input FIFO holds at least 180 beats.
     - Top-level ``program_throughput`` at a read latency of 200 cycles
   * - E5
     - A data part whose last byte is byte 29 of a beat (Z = 48, ``kb`` = 11, 62 bytes). The CRC takes bytes 30 and 31 of the last fetched beat and bytes 0 and 1 of a beat that is never fetched, which the fix of E1 does not cover, because the data part does not end on a beat boundary.
     - high
     - The encoder makes the payload's last beat itself whenever the data part does not reach it, that is when the data part is empty, ends on a beat boundary or leaves fewer than four bytes of its last beat.
     - Encoder unit tests ``random`` and ``boundary`` on ``enc_z48``, and top-level ``program_readback`` (``enc_z48`` on both builds)

Media health review
-------------------

The media health monitor, which scores reads and asks for block refreshes,
changed the architecture after the first release, so its plan went through
the same review before its RTL was written. Each case below changed the plan.
The tests named are top-level tests unless they say otherwise. Each runs on
both builds, except ``throughput_health``, which runs on the enterprise build
only.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - H1
     - Eight hot blocks fold to one set and are read in turn. A new entry that starts from zero makes every miss evict the newest entry, so four of the blocks never count past one sense and are never reported.
     - high
     - Each set keeps a floor, the largest count evicted from it since the last clear, and a new entry starts from the floor. A stored count is then an upper bound of the block's senses, so a READ_DISTURB request can come early but never late. ``HEALTH_STATUS.FLOOR`` shows the largest floor.
     - ``health_hot_set``, which checks every block's request against the reference model
   * - H2
     - A cold block decodes once with a high score while the refresh queue is full. The request is dropped, and only the block's next decode could raise it again.
     - high
     - A request that finds the queue full is kept in its entry as pending, and a walk of the sets queues it when the queue has room. A pending entry is evicted only when all four ways of its set are pending, and the request is then counted in ``STAT_REFRESH_LOST``.
     - ``health_held`` (port held through 24 requests, then a pending entry evicted) and ``health_refresh_bp``
   * - H3
     - An aged block's tracker entries hold offsets near -20. The block is erased and programmed again, its next read uses the stale offsets, and the score counts them as charge loss, so a fresh block is refreshed again and again.
     - high
     - An erase notification is also queued for the tracker, whose walk invalidates every entry with the erased die and block in cycles without a lookup or update.
     - ``health_erase_tracker``, and the tracker unit tests ``erase_basic`` to ``erase_hazard``
   * - H4
     - An erase notification written while the monitor is disabled is dropped. The entry keeps its count and its requested bit, so the block's new data is never reported.
     - high
     - Erase events are applied whenever no sweep runs, whether the monitor is enabled or not.
     - ``health_erase_disabled``
   * - H5
     - Software writes ``TRACKER_SPLIT`` at any time. After W changes from 10 to 11, the rows of one block count under another entry, so a disturbed block can take another full threshold of reads before its request.
     - high
     - The monitor keeps its own copy of W, loaded after reset and when a clear starts.
     - ``health_split``
   * - H6
     - Sixty-four jobs read one block back to back. If an event waited three cycles for an earlier write of the same set, the sense FIFO would fill and the read issuer would wait on the monitor.
     - medium
     - The table forwards the set of an event still in its pipeline, so it takes one event a cycle whatever the sets.
     - ``health_same_block`` (flash request rate within 5 % of the rate with the monitor disabled) and ``throughput_health`` (9 GB/s with the monitor enabled and the refresh port held low). ``throughput_health`` is a known failure: on its seed it measures 8.596 GB/s, and the plain throughput test misses 9 GB/s on that seed too with the monitor disabled (8.676 GB/s)
   * - H7
     - A stripe member stopped before a decode of its own ends UNCORRECTABLE, and a decode event for it adds the uncorrectable weight to a healthy block.
     - medium
     - A member makes a decode event only when recovery finishes it OK or UNCORRECTABLE from a decode result of its own and it was not told to stop. Recovery marks such a finish, and the top sends the event when stripe rebuild takes the finish.
     - ``health_stripe`` (RTL only, because it reads the member events inside the top), and the finish queue unit test ``random``

LLR adaptation review
---------------------

The LLR adaptation unit, which rewrites the LLR table from the statistics of
soft decodes, was reviewed in the same way before its RTL was written. Each
case below changed the plan. The tests named are top-level tests and run on
both builds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A1
     - A key with index 0 seen 90 % of the time under a 0 and almost never under a 1 gives a value near 263 / 16, and a gain of 1.0 rounds it to +16. Written into a 5-bit entry it reads as -16, so the most confident zeros start as strong ones, the key's soft decodes stop converging and the unit never sees a frame that could repair the set.
     - high
     - Every value is clipped to -15 to +15, and the profile unit asserts that every value of a set write fits.
     - ``adapt_clip`` (gain 0xFF, both limits reached on a seven- and a three-strobe key, read back through ``LLR_DATA``), and the unit tests
   * - A2
     - A stripe member's payload goes to stripe rebuild and gets no verdict from the write path, and a stopped member gets none either. Each would hold one of the four queue entries for good, and after four of them no payload credit is given and every later soft job hangs. Verdicts paired by order also give a frame an earlier frame's verdict after a clear or a disable dropped entries.
     - high
     - Member frames are never counted and never wait for the credit. Frames and verdicts are paired by context, a dropped entry keeps its place until its own verdict is matched (also when the clear or disable comes while that verdict is still in the queue's delay stages), an unmatched verdict is ignored, and a frame counts only if the unit was enabled at its dispatch.
     - ``adapt_stripe`` (soft-decoded members and a second failing member, then eight soft host jobs, with member frames absent from every bin and counter) and ``adapt_drop`` (clear and disable with four frames under held write responses and a fifth waiting for the credit, then failing verdicts)
   * - A3
     - TLC blocks use profile 2 and QLC blocks profile 5 with the same page types and buckets, so one key pools both media and QLC statistics set profile 2's values.
     - medium
     - Each profile has a 2-bit media group in the key (128 keys), and an update writes only the profiles of its group whose mask bit is set.
     - ``adapt_groups`` (two profiles in two groups on a TLC and a QLC die)
   * - A4
     - An update starts with mask bit 3 set. Software clears the bit and loads profile 3's set, and the engine reaches profile 3 afterwards and overwrites it. A lowered window also waited for one more update at the old window.
     - medium
     - The mask is read when each set write is taken, and the window is compared at each add.
     - ``adapt_mask`` (bit 14 cleared while the update runs, then profile 14 loaded by software)
   * - A5
     - Frames A and B share a key, and A's verdict starts an update while B waits for the soft decoder. Whether B fetches the old or the new set depends on internal timing, and so do its iterations and perhaps its status.
     - medium
     - Set writes come within a stated window after the write response that completes the verdict, and the specification lets a frame whose set fetch may fall in that window use either set. The reference model accepts either outcome there, and directed tests keep their frames out of the window.
     - ``adapt_race`` (80 soft jobs of two keys during updates), ``adapt_random`` (150 soft jobs with clears, disables and setting writes, a soft read inside an update window), and the directed tests, which run their frames one at a time
