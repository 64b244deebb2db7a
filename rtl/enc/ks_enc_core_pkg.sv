// Encoder datapath types

package ks_enc_core_pkg;
  import ks_pkg::*;

  // Column map copies and the rotators that apply one column's circulants
  localparam int unsigned MapCopies = 2;
  localparam int unsigned Rotators = MaxCircPerCol;

  // Z and every column offset are whole 16-bit words
  localparam int unsigned WordW = 16;
  localparam int unsigned BeatWords = BeatW / WordW;
  localparam int unsigned WordIndexW = $clog2(BeatWords);
  localparam int unsigned WordCountW = $clog2(BeatWords + 1);
  localparam int unsigned WordSumW = WordCountW + 1;

  typedef logic [$clog2(MapCopies)-1:0] copy_t;
  typedef logic [WordIndexW-1:0] word_index_t;
  typedef logic [WordCountW-1:0] word_count_t;
  typedef logic [WordSumW-1:0] word_sum_t;

  // Job bound to the column map copy it will read
  typedef struct packed {
    copy_t    copy;
    enc_job_t job;
  } enc_bound_t;

  // Payload column on its way to the accumulator
  typedef struct packed {
    logic         first;
    logic         last;
    block_col_t   col;
    copy_t        copy;
    profile_t     profile;
    gen_t         gen;
    geom_t        geom;
    parity_info_t parity;
  } enc_col_tag_t;

  // Job of a lambda set handed to the solver
  typedef struct packed {
    geom_t        geom;
    parity_info_t parity;
  } enc_solve_job_t;

  // Parity column on its way to the packer
  typedef struct packed {
    logic first;
    logic last;
    z_t   z;
  } enc_par_tag_t;

  // Payload's last beat, kept for the merge with the first parity bits
  typedef struct packed {
    word_index_t k_word;
    beat_t       data;
  } enc_merge_t;

endpackage
