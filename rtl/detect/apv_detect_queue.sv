// Detection entry queue

module apv_detect_queue
  import apv_pkg::*;
  import apv_detect_pkg::*;
#(
    parameter int unsigned INPUTS = LANES + 2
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

  fifo_entry_t [QUEUE_DEPTH-1:0] slot_r;
  logic [QUEUE_PTR_W-1:0] head_r;
  logic [QUEUE_PTR_W-1:0] tail_r;
  logic [QUEUE_COUNT_W-1:0] count_r;
  logic [QUEUE_COUNT_W-1:0] push_count;
  logic [QUEUE_COUNT_W-1:0] pop_count;
  logic [INPUTS-1:0][ORDER_W-1:0] rank;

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
    for (int index = 0; index < INPUTS; index++) begin
      if (i_valid[index]) begin
        slot_r[tail_r+QUEUE_PTR_W'(rank[index])] <= i_entry[index];
      end
    end
  end

  assign o_valid[0] = count_r != '0;
  assign o_valid[1] = count_r >= QUEUE_COUNT_W'(2);
  assign o_entry[0] = slot_r[head_r];
  assign o_entry[1] = slot_r[head_r+1'b1];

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
