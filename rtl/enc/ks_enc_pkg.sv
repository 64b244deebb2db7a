// Encoder internal types

package ks_enc_pkg;
  import ks_pkg::*;

  // Jobs between acceptance and completion
  localparam int unsigned EncJobs = 8;
  localparam int unsigned JobSeqW = $clog2(EncJobs) + 1;

  // Descriptors between acceptance and decision. Each may hold a profile use
  // beside those of the open jobs.
  localparam int unsigned EncInFlight = 4;
  localparam int unsigned EncUses = EncInFlight + EncJobs;

  localparam int unsigned ByteOffW = $clog2(BeatBytes);
  localparam int unsigned BeatAddrW = AddrW - ByteOffW;
  localparam int unsigned SlotIdxW = $clog2(EncSlots);

  typedef logic [JobSeqW-1:0] job_seq_t;
  typedef logic [BeatIndexW-1:0] beat_count_t;
  typedef logic [SlotIdxW-1:0] slot_idx_t;

  // Place of a job in the completion order
  typedef struct packed {
    job_seq_t seq;
    tag_t tag;
    profile_t profile;
    desc_cause_e cause;
  } enc_order_t;

  // Reads of one data part
  typedef struct packed {
    logic [BeatAddrW-1:0] src;
    beat_count_t beats;
  } enc_fetch_t;

  // Payload layout of one job: data beats, bytes of the last data beat (0
  // for a whole beat), a payload beat made after the data part, and a last
  // payload beat that the first parity beat replaces
  typedef struct packed {
    job_seq_t seq;
    beat_count_t data_beats;
    logic [ByteOffW-1:0] tail_bytes;
    logic made;
    logic partial;
  } enc_crc_job_t;

  // Request of one job, sent once its codeword is complete
  typedef struct packed {
    job_seq_t  seq;
    prog_req_t req;
  } enc_out_job_t;

  // R beat as kept in the input FIFO
  typedef struct packed {
    logic [1:0] rresp;
    beat_t data;
  } enc_read_beat_t;

  // Payload beat to the codeword buffer, data apart. The outcome of the
  // job's reads and its CRC travel with the last beat.
  typedef struct packed {
    job_seq_t seq;
    logic first;
    logic last;
    logic write;
    logic failed;
    logic [1:0] rresp;
    logic [CrcW-1:0] crc;
  } enc_pay_meta_t;

  // Codeword held in a buffer slot
  typedef struct packed {
    job_seq_t seq;
    logic failed;
    logic [1:0] rresp;
    logic [CrcW-1:0] crc;
    beat_count_t beats;
  } enc_slot_info_t;

  // Outcome of a job leaving the output stage
  typedef struct packed {
    job_seq_t seq;
    prog_status_e status;
    logic [1:0] rresp;
    logic [CrcW-1:0] crc;
  } enc_finish_t;

endpackage
