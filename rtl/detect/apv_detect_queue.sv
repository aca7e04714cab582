// Detection entry queue

module apv_detect_queue
  import apv_pkg::*;
  import apv_detect_pkg::*;
#(
    parameter int unsigned INPUTS = CANDS + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries of one beat in order, at most BEAT_ENTRIES set
    input logic        [INPUTS-1:0] i_valid,
    input fifo_entry_t [INPUTS-1:0] i_entry,

    // Oldest two entries, lane 0 first
    output logic        [1:0] o_valid,
    output fifo_entry_t [1:0] o_entry
);

  localparam int unsigned ORDER_W = $clog2(INPUTS + 1);
  localparam int unsigned ENTRY_W = $bits(fifo_entry_t);
  localparam int unsigned BANK_W = $clog2(BEAT_ENTRIES);
  localparam int unsigned ROW_W = QUEUE_PTR_W - BANK_W;

  // Entry i of the queue sits in bank i mod BEAT_ENTRIES, so the entries of one beat land in
  // different banks and every bank takes at most one write a cycle
  logic [QUEUE_ROWS-1:0][BEAT_ENTRIES-1:0][ENTRY_W-1:0] slot_r;
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;
  logic [QUEUE_COUNT_W-1:0] count_r;
  logic [QUEUE_COUNT_W-1:0] push_count;
  logic [QUEUE_COUNT_W-1:0] pop_count;
  logic [INPUTS-1:0][ORDER_W-1:0] rank;
  logic [BEAT_ENTRIES-1:0][ENTRY_W-1:0] packed_entry;
  logic [BEAT_ENTRIES-1:0][ENTRY_W-1:0] bank_data;
  logic [BEAT_ENTRIES-1:0][ROW_W-1:0] bank_row;
  logic [BEAT_ENTRIES-1:0] bank_write;
  logic [1:0][QUEUE_PTR_W-1:0] read_pos;
  logic [1:0] out_valid_r;
  fifo_entry_t [1:0] out_entry_r;

  // Rank each valid input among the earlier ones
  always_comb begin
    logic [ORDER_W-1:0] seen;
    seen = '0;
    for (int index = 0; index < INPUTS; index++) begin
      rank[index] = seen;
      seen = seen + ORDER_W'(i_valid[index]);
    end
    push_count = QUEUE_COUNT_W'(seen);
  end

  // Pack the entries of the beat in order
  always_comb begin
    packed_entry = '0;
    for (int index = 0; index < INPUTS; index++) begin
      for (int place = 0; place < BEAT_ENTRIES; place++) begin
        if (i_valid[index] && (rank[index] == ORDER_W'(place))) begin
          packed_entry[place] = packed_entry[place] | ENTRY_W'(i_entry[index]);
        end
      end
    end
  end

  // Rotate the packed entries onto the banks from the tail. A bank below the tail's bank takes
  // its entry in the next row.
  always_comb begin
    logic [BANK_W-1:0] place;
    for (int bank = 0; bank < BEAT_ENTRIES; bank++) begin
      place = BANK_W'(bank) - tail_r[BANK_W-1:0];
      bank_data[bank] = packed_entry[place];
      bank_row[bank] = tail_r[QUEUE_PTR_W-1:BANK_W] + ROW_W'(BANK_W'(bank) < tail_r[BANK_W-1:0]);
      bank_write[bank] = QUEUE_COUNT_W'(place) < push_count;
    end
  end

  // Every entry leaves as soon as an output lane is free
  assign pop_count = (count_r >= QUEUE_COUNT_W'(2)) ? QUEUE_COUNT_W'(2) : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + QUEUE_PTR_W'(pop_count);
      tail_r  <= tail_r + QUEUE_PTR_W'(push_count);
      count_r <= count_r + push_count - pop_count;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BEAT_ENTRIES; bank++) begin
      if (bank_write[bank]) begin
        slot_r[bank_row[bank]][bank] <= bank_data[bank];
      end
    end
  end

  // Send the two oldest entries from flops
  assign read_pos[0] = head_r;
  assign read_pos[1] = head_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r[0] <= count_r != '0;
      out_valid_r[1] <= count_r >= QUEUE_COUNT_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      out_entry_r[lane] <= fifo_entry_t'(
          slot_r[read_pos[lane][QUEUE_PTR_W-1:BANK_W]][read_pos[lane][BANK_W-1:0]]);
    end
  end

  assign o_valid = out_valid_r;
  assign o_entry = out_entry_r;

`ifndef SYNTHESIS
  a_beat_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_count <= QUEUE_COUNT_W'(BEAT_ENTRIES))
  else $error("apv_detect_queue too many entries in one beat");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + push_count - pop_count <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  else $error("apv_detect_queue overflow");
`endif

endmodule
