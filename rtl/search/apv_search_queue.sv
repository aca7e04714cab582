// Search record queue

module apv_search_queue
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned DEPTH    = RECORD_QUEUE_DEPTH,
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS,
    parameter int unsigned PUSHES   = LANE_PORTS
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic    [  PUSHES-1:0] i_push,
    input  record_t [  PUSHES-1:0] i_record,
    output logic                   o_valid,
    output record_t                o_head,
    input  logic                   i_pop,
    output logic    [CONTEXTS-1:0] o_busy,
    output logic                   o_valid_nxt
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  record_t [   DEPTH-1:0]             entry_r;
  logic    [   PTR_W-1:0]             head_r;
  logic    [   PTR_W-1:0]             tail_r;
  logic    [  FILL_W-1:0]             count_r;
  logic    [  FILL_W-1:0]             count_nxt;
  logic    [   PTR_W-1:0]             tail_nxt;
  logic    [CONTEXTS-1:0][FILL_W-1:0] held_r;
  logic                               pop;

  assign pop     = i_pop && (count_r != '0);
  assign o_valid = (count_r != '0);
  assign o_head  = entry_r[head_r];

  // Write the pushes in port order behind the tail
  always_comb begin
    count_nxt = count_r - FILL_W'(pop);
    tail_nxt  = tail_r;
    for (int port = 0; port < PUSHES; port++) begin
      if (i_push[port]) begin
        tail_nxt  = tail_nxt + 1'b1;
        count_nxt = count_nxt + 1'b1;
      end
    end
  end

  // Tell the lane whether a record waits in the next cycle
  assign o_valid_nxt = !i_flush && (count_nxt != '0);

  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] slot;
    slot = tail_r;
    for (int port = 0; port < PUSHES; port++) begin
      if (i_push[port]) begin
        entry_r[slot] <= i_record[port];
        slot = slot + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + PTR_W'(pop);
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Count the records each context has waiting, so that its walk can tell when they are done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [FILL_W-1:0] held;
        held = held_r[c];
        for (int port = 0; port < PUSHES; port++) begin
          if (i_push[port] && i_record[port].ctx[INDEX_W-1:0] == INDEX_W'(c)) begin
            held = held + 1'b1;
          end
        end
        if (pop && o_head.ctx[INDEX_W-1:0] == INDEX_W'(c)) begin
          held = held - 1'b1;
        end
        held_r[c] <= held;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      o_busy[c] = (held_r[c] != '0);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) count_nxt <= FILL_W'(DEPTH))
  else $error("apv_search_queue pushed into a full queue");

  a_valid_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid_nxt |=> o_valid)
  else $error("apv_search_queue next valid promised a record that is not there");

  a_empty_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid_nxt |=> !o_valid)
  else $error("apv_search_queue next valid missed a record");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> o_valid)
  else $error("apv_search_queue popped while empty");

  a_depth_power_of_two :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0)
  else $error("apv_search_queue depth is not a power of two");
`endif

endmodule
