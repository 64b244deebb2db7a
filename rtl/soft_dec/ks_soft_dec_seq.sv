// Soft decoder edge sequencer

`include "ks_assert.svh"

module ks_soft_dec_seq
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass control: iterations 1 to max_iter, or one syndrome pass
    input  logic             start_i,
    input  logic             syndrome_i,
    input  logic [IterW-1:0] max_iter_i,
    input  logic             stop_i,
    output logic             busy_o,

    // Code of the frame
    input logic [BlockRowW-1:0]                mb_i,
    input logic [          2:0]                split_i,
    input logic [   WidthW-1:0]                width_i,
    input logic [  MaxRows-1:0][CircAddrW-1:0] row_start_i,
    input logic [  MaxRows-1:0][     DegW-1:0] row_degree_i,

    // List copy
    output logic                        re_o,
    output logic        [CircAddrW-1:0] raddr_o,
    input  circ_entry_t                 rdata_i,

    // Edge stream to phase one, with the head of the next cycle
    output logic  edge_valid_o,
    input  logic  edge_ready_i,
    output edge_t edge_o,
    output edge_t edge_next_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned RestCountW = $clog2(QueueDepth);

  logic active_q;
  logic syndrome_q;
  logic [IterW-1:0] max_iter_q;
  logic [IterW-1:0] iter_q;
  block_row_t row_q;
  logic [SubW-1:0] sub_q;
  logic [EdgeIdxW-1:0] index_q;
  logic [CircAddrW-1:0] circ_q;

  logic [QueueCountW-1:0] queue_count;
  logic issue;
  logic edge_last;
  logic sub_last;
  logic pair;
  logic row_last;
  block_row_t next_row;

  // Issue while the queue has room for everything in flight
  logic read_valid_q;
  edge_t read_edge_q;

  assign issue = active_q && !stop_i && 32'(queue_count) + 32'(read_valid_q) < QueueDepth;

  assign edge_last = 32'(index_q) + 1 == 32'(row_degree_i[row_q]);
  // The syndrome pass reads sub-layers q and q + 1 of a row together
  assign pair = syndrome_q && 32'(sub_q) + 1 < 32'(split_i);
  assign sub_last = 32'(sub_q) + (pair ? 2 : 1) == 32'(split_i);
  assign row_last = row_q == mb_i - 1'b1;
  assign next_row = row_last ? '0 : row_q + 1'b1;

  // Walk iterations, block rows, sub-layers and circulants
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      syndrome_q <= 1'b0;
      max_iter_q <= '0;
      iter_q <= '0;
      row_q <= '0;
      sub_q <= '0;
      index_q <= '0;
      circ_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (start_i) begin
        active_q <= 1'b1;
        syndrome_q <= syndrome_i;
        max_iter_q <= max_iter_i;
        iter_q <= IterW'(1);
        row_q <= '0;
        sub_q <= '0;
        index_q <= '0;
        circ_q <= row_start_i[0];
      end else if (stop_i) begin
        active_q <= 1'b0;
      end else if (issue) begin
        if (!edge_last) begin
          index_q <= index_q + 1'b1;
          circ_q  <= circ_q + 1'b1;
        end else begin
          index_q <= '0;
          if (!sub_last) begin
            sub_q  <= sub_q + (pair ? SubW'(2) : SubW'(1));
            circ_q <= row_start_i[row_q];
          end else begin
            sub_q  <= '0;
            row_q  <= next_row;
            circ_q <= row_start_i[next_row];
            // Follow the last iteration with the syndrome pass at once. A stop
            // drops it when that iteration turns out clean.
            if (row_last) begin
              if (syndrome_q) begin
                active_q <= 1'b0;
              end else if (iter_q == max_iter_q) begin
                syndrome_q <= 1'b1;
              end
              iter_q <= iter_q + 1'b1;
            end
          end
        end
      end
    end
  end

  // Describe the edge read this cycle
  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_edge_q <= '{
          col: '0,
          word: '0,
          rot: '0,
          circ: circ_q,
          sub: sub_q,
          row: row_q,
          index: index_q,
          first: index_q == '0,
          last: edge_last,
          iter_first: iter_q == IterW'(1),
          layer_first: row_q == '0 && sub_q == '0,
          layer_last: row_last && sub_last,
          iter: iter_q,
          syndrome: syndrome_q,
          pair: pair,
          word2: '0,
          rot2: '0
      };
    end
  end

  assign re_o = issue;
  assign raddr_o = circ_q;

  // Word (c, (q + s) mod m), rotated by floor((q + s) / m) mod Q. Sub-layer
  // q + 1 reads the next word, or word 0 rotated one further after the last.
  edge_t push_edge;
  logic [2:0] sum;
  logic wrap;
  logic [RotW:0] rot;
  logic [2:0] word;
  logic word_wrap;
  logic [RotW:0] rot2;

  always_comb begin
    sum = 3'(read_edge_q.sub) + 3'(rdata_i.shift_mod);
    wrap = sum >= split_i;
    rot = (RotW + 1)'(rdata_i.shift_div) + (RotW + 1)'(wrap);
    word = wrap ? sum - split_i : sum;
    word_wrap = word + 3'd1 == split_i;
    rot2 = rot + (RotW + 1)'(word_wrap);
    push_edge = read_edge_q;
    push_edge.col = rdata_i.col;
    push_edge.word = SubW'(word);
    push_edge.rot = 32'(rot) == 32'(width_i) ? '0 : RotW'(rot);
    push_edge.word2 = word_wrap ? '0 : SubW'(word + 3'd1);
    push_edge.rot2 = 32'(rot2) == 32'(width_i) ? '0 : RotW'(rot2);
  end

  // The queue head is a register of its own, so that its next value gives
  // phase one's APP read address a cycle ahead. It takes a pushed edge
  // directly when nothing waits behind it, as a FIFO head would.
  logic head_valid_q;
  edge_t head_q;
  edge_t head_d;
  logic head_free;
  logic head_bypass;
  logic rest_valid;
  logic rest_ready;
  edge_t rest_head;
  logic [RestCountW-1:0] rest_count;

  assign head_free = !head_valid_q || edge_ready_i;
  assign head_bypass = read_valid_q && head_free && !rest_valid;
  assign head_d = !head_free ? head_q : rest_valid ? rest_head : push_edge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= rest_valid || read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  ks_fifo #(
      .WIDTH($bits(edge_t)),
      .DEPTH(QueueDepth - 1)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_valid_q && !head_bypass),
      .in_ready_o (rest_ready),
      .in_data_i  (push_edge),
      .out_valid_o(rest_valid),
      .out_ready_i(head_free),
      .out_data_o (rest_head),
      .count_o    (rest_count)
  );

  assign queue_count = QueueCountW'(rest_count) + QueueCountW'(head_valid_q);
  assign edge_valid_o = head_valid_q;
  assign edge_o = head_q;
  assign edge_next_o = head_d;

  assign busy_o = active_q || read_valid_q || queue_count != '0;

  `KS_ASSERT(push_room_a, read_valid_q && !head_bypass |-> rest_ready)
  `KS_ASSERT(rest_behind_head_a, rest_valid |-> head_valid_q)
  `KS_ASSERT(queue_bound_a, 32'(queue_count) <= QueueDepth)
  `KS_ASSERT(start_idle_a, start_i |-> !active_q)
  `KS_ASSERT(degree_nonzero_a, active_q |-> row_degree_i[row_q] != '0)
  `KS_ASSERT(rot_range_a, read_valid_q |-> 32'(push_edge.rot) < 32'(width_i))
  `KS_ASSERT(word_range_a, read_valid_q |-> 32'(push_edge.word) < 32'(split_i))
  `KS_ASSERT(rot2_range_a, read_valid_q && push_edge.pair |-> 32'(push_edge.rot2) < 32'(width_i))

endmodule
