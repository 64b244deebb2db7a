Test plan
=========

The block is verified by one transaction-level reference model and the tests
that use it, both written from the specification without reading the RTL.
The hard decoder also has a testbench of its own. Every test is self-checking,
runs on a fixed seed from random initial state with assertions on, and stops on
a cycle watchdog when the block hangs.

Top-level tests
---------------

The top-level testbench (``dv/top``) drives the descriptor stream, APB and the
flash data stream through bus-functional models, and takes completions, AXI4
writes and flash requests with random backpressure. A channel sequencer model
holds each read for a latency in the tR range and interleaves the beats of many
reads. Behind it a NAND die model gives each bit a threshold voltage from
per-state distributions with retention drift, and reads it at the thresholds
moved by the request's offsets. The scoreboard predicts every completion field
from what the channel returned and what the AXI slave answered, checks the
written memory, and checks that every job completes exactly once and that no
OK completion carries data whose CRC does not match.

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
     - Enterprise build only: corrected payload rate for Z = 256, ``kb`` = 140, about three iterations on average, with the channel latency in the tR range. Fails below 9 GB/s

Hard decoder testbench
----------------------

The hard decoder's testbench (``dv/hard_dec``) runs ``ks_hard_dec`` alone for
256 and 128 lanes against models of the profile unit and staging, and compares
every result field and payload beat with the bit-exact reference decoder.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``clean``
     - Frames with no errors converge with 0 iterations
   * - ``correct``
     - Frames with correctable errors
   * - ``mixed``
     - Z = 32 and Z = 256 frames back to back and interleaved
   * - ``fail``
     - Frames that reach the iteration limit
   * - ``wrong``
     - Error patterns that converge to a wrong codeword
   * - ``reload``
     - Profiles reloaded under the same number with another matrix, including the same load generation, so only the invalidate forces a refetch
   * - ``settings``
     - Iteration limits from 0 to 255 and several threshold sets
   * - ``reset``
     - Reset in the middle of a frame and a dispatch in the first cycle after it
   * - ``random``
     - Random profiles, errors and backpressure
   * - ``sense``
     - A corrupted staging row must be reported as a mismatch, so the checks can fail
   * - ``throughput``
     - Cycles per frame for Z = 256 and ``kb`` = 140 at about three iterations on average. Fails above 634

Other suites
------------

``dv/lib/run.sh`` tests the library modules, and ``dv/regs/run.sh`` checks the
C register header against the register file through APB on both builds.
``dv/mutants/run.sh`` runs the mutant table.

Cases for units not built yet
-----------------------------

These cases come from the design review and belong to units that come later.
Each becomes a top-level test when its unit is built.

.. list-table::
   :header-rows: 1

   * - Case
     - Test to add
   * - Stripe rebuild with the per-die recovery limit at its minimum and members on a die whose places are taken
     - Every job completes, and no die's places deadlock
   * - A flash error or read timeout on a job that names a stripe, on its first read and on a later recovery read
     - The job is rebuilt from the other members, and FLASH_ERROR is reported only without a stripe
   * - Soft read with a short plane 1 and its context reused at once
     - The later planes are dropped, and the next job's soft read is not disturbed
   * - A second failing stripe member followed by an OPEN of the profile
     - The OPEN is refused until every member has drained
   * - Strobe count and LLR entries changed while soft reads are in flight
     - Each read is assembled and looked up with its own strobe count
   * - Soft reads interleaved beat by beat with hard reads, and soft planes of one to three beats
     - No strobe count is lost, and the input rate is measured under concurrent hard traffic
   * - A codeword that needs every step except stripe rebuild, with the valley two or more steps away
     - It finishes within 12 reads
