// Particle store

module apv_pstore
  import apv_pkg::*;
  import apv_pstore_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1280,
    parameter int unsigned MAX_HEIGHT = 1024,
    parameter int unsigned MAX_PARTICLES = 8192,
    parameter int unsigned PORTS = 3,
    parameter int unsigned SIDE_PORT = PORTS - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries from the fitter
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  fit_out_t i_in,

    // Slot state
    output slot_desc_t [ SLOTS-1:0] o_desc,
    output logic                    o_close_valid,
    output logic       [SLOT_W-1:0] o_close_slot,

    // Run ends, in order with the closes
    output logic               o_stop_valid,
    output logic [FRAME_W-1:0] o_stop_frame,
    output logic               o_stop_empty,

    // Access ports
    input  logic    [PORTS-1:0] i_req_valid,
    output logic    [PORTS-1:0] o_req_ready,
    input  ps_req_t [PORTS-1:0] i_req,
    output logic    [PORTS-1:0] o_rsp_valid,
    output ps_rsp_t [PORTS-1:0] o_rsp,
    output head_t   [PORTS-1:0] o_rsp_pair
);

  localparam int unsigned MAX_BINS_X = MAX_WIDTH / 16;
  localparam int unsigned MAX_BINS_Y = MAX_HEIGHT / 16;
  localparam int unsigned REC_ADDR_W = (MAX_PARTICLES > 1) ? $clog2(MAX_PARTICLES) : 1;
  localparam int unsigned ACROSS_W = BINX_W + 1;
  localparam int unsigned DOWN_W = BINY_W + 1;
  localparam int unsigned HEAD_W = $bits(head_t);

  // Record words in four banks by the low index bits, so that reads of one slot can meet
  // without waiting
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = MAX_PARTICLES / BANKS;
  localparam int unsigned BANK_ADDR_W = REC_ADDR_W - BANK_W;

  // Side bits of 32 records to a word, read by one port only
  localparam int unsigned SIDE_W = REC_SIDE_W;
  localparam int unsigned SIDE_WORD_W = 128;
  localparam int unsigned SIDE_PER_WORD = SIDE_WORD_W / SIDE_W;
  localparam int unsigned SIDE_LANE_W = $clog2(SIDE_PER_WORD);
  localparam int unsigned SIDE_DEPTH = (MAX_PARTICLES + SIDE_PER_WORD - 1) / SIDE_PER_WORD;
  localparam int unsigned SIDE_ADDR_W = (SIDE_DEPTH > 1) ? $clog2(SIDE_DEPTH) : 1;

  // Bin heads: four to a word, and every bin row starts a word, so no word spans two rows
  localparam int unsigned HEAD_WORD_W = 64;
  localparam int unsigned HEADS_PER_WORD = PS_HEADS_PER_WORD;
  localparam int unsigned HEAD_LANE_W = $clog2(HEADS_PER_WORD);
  localparam int unsigned HEAD_ROW_WORDS = (MAX_BINS_X + HEADS_PER_WORD - 1) / HEADS_PER_WORD;
  localparam int unsigned HEAD_DEPTH = HEAD_ROW_WORDS * MAX_BINS_Y;
  localparam int unsigned HEAD_ADDR_W = (HEAD_DEPTH > 1) ? $clog2(HEAD_DEPTH) : 1;

  typedef struct packed {
    logic                   blank;
    ps_op_e                 op;
    logic [SLOT_W-1:0]      slot;
    logic [BANK_W-1:0]      bank;
    logic [HEAD_LANE_W-1:0] head_lane;
    logic [SIDE_LANE_W-1:0] side_lane;
  } stage_t;

  typedef struct packed {
    stage_t                 stage;
    logic [HEAD_ADDR_W-1:0] head_addr;
    logic [BANK_ADDR_W-1:0] word;
    logic [SIDE_ADDR_W-1:0] side_addr;
  } entry_t;

  // Fill path
  slot_desc_t [      SLOTS-1:0]                             desc;
  logic       [      SLOTS-1:0][   ACROSS_W-1:0]            bins_across;
  logic       [      SLOTS-1:0][     DOWN_W-1:0]            bins_down;
  logic       [      SLOTS-1:0]                             slot_filling;
  logic       [     SLOT_W-1:0]                             fill_slot;
  logic                                                     fill_rec_we;
  logic       [ REC_ADDR_W-1:0]                             fill_rec_addr;
  rec_main_t                                                fill_rec_wdata;
  logic                                                     fill_side_we;
  logic       [SIDE_ADDR_W-1:0]                             fill_side_addr;
  logic       [SIDE_WORD_W-1:0]                             fill_side_wdata;
  logic                                                     fill_head_we;
  logic       [HEAD_ADDR_W-1:0]                             fill_head_addr;
  logic       [HEAD_WORD_W-1:0]                             fill_head_wdata;

  // Offered requests
  logic       [      PORTS-1:0][     SLOT_W-1:0]            port_slot;
  logic       [      PORTS-1:0]                             port_outside;
  entry_t     [      PORTS-1:0]                             port_entry;
  logic       [      PORTS-1:0]                             port_room;
  logic       [      PORTS-1:0]                             port_accept;

  // Requests in front of the arbiters, taken as they arrive or from the register that holds
  // them while they wait for their RAM
  logic       [      PORTS-1:0]                             port_held;
  entry_t     [      PORTS-1:0]                             port_front_r;
  logic       [      PORTS-1:0]                             port_valid;
  entry_t     [      PORTS-1:0]                             port_offer;
  stage_t     [      PORTS-1:0]                             port_r;
  logic       [      PORTS-1:0][HEAD_ADDR_W-1:0]            port_head_addr;
  logic       [      PORTS-1:0][BANK_ADDR_W-1:0]            port_word;
  logic       [      PORTS-1:0][SIDE_ADDR_W-1:0]            port_side_addr;

  // Arbitration of the waiting requests, one head array and four record banks per slot
  logic       [      SLOTS-1:0][      PORTS-1:0]            head_request;
  logic       [      SLOTS-1:0][      PORTS-1:0]            head_grant;
  logic       [      SLOTS-1:0][      BANKS-1:0][PORTS-1:0] bank_request;
  logic       [      SLOTS-1:0][      BANKS-1:0][PORTS-1:0] bank_grant;
  logic       [      PORTS-1:0]                             port_granted;
  logic       [      SLOTS-1:0][      PORTS-1:0]            head_select;
  logic       [      SLOTS-1:0][      BANKS-1:0][PORTS-1:0] bank_select;

  // Response pipeline, the RAM read data is valid in the third stage only
  logic       [      PORTS-1:0]                             stage2_valid_r;
  stage_t     [      PORTS-1:0]                             stage2_r;
  logic       [      PORTS-1:0]                             stage3_valid_r;
  stage_t     [      PORTS-1:0]                             stage3_r;
  logic       [      SLOTS-1:0][HEAD_WORD_W-1:0]            head_rdata;
  rec_main_t  [      SLOTS-1:0][      BANKS-1:0]            rec_rdata;
  logic       [      SLOTS-1:0][SIDE_WORD_W-1:0]            side_rdata;
  ps_rsp_t    [      PORTS-1:0]                             rsp_nxt;
  logic       [      PORTS-1:0]                             rsp_valid_r;
  ps_rsp_t    [      PORTS-1:0]                             rsp_r;
  head_t      [      PORTS-1:0]                             pair_nxt;
  head_t      [      PORTS-1:0]                             pair_r;

  // Bin row times the head words of a row, as shifted copies of the row
  function automatic logic [HEAD_ADDR_W-1:0] head_address(input logic [BINY_W-1:0] by,
                                                          input logic [BINX_W-1:0] bx);
    logic [HEAD_ADDR_W-1:0] sum;
    sum = HEAD_ADDR_W'(bx >> HEAD_LANE_W);
    for (int bit_index = 0; bit_index < BINX_W; bit_index++) begin
      if (((HEAD_ROW_WORDS >> bit_index) & 1) != 0) begin
        sum = sum + (HEAD_ADDR_W'(by) << bit_index);
      end
    end
    return sum;
  endfunction

  apv_pstore_fill #(
      .MAX_WIDTH     (MAX_WIDTH),
      .MAX_HEIGHT    (MAX_HEIGHT),
      .MAX_PARTICLES (MAX_PARTICLES),
      .SIDE_PER_WORD (SIDE_PER_WORD),
      .SIDE_WORD_W   (SIDE_WORD_W),
      .HEADS_PER_WORD(HEADS_PER_WORD),
      .HEAD_WORD_W   (HEAD_WORD_W)
  ) u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_in_valid   (i_in_valid),
      .o_in_ready   (o_in_ready),
      .i_in         (i_in),
      .o_desc       (desc),
      .o_bins_across(bins_across),
      .o_bins_down  (bins_down),
      .o_close_valid(o_close_valid),
      .o_close_slot (o_close_slot),
      .o_stop_valid (o_stop_valid),
      .o_stop_frame (o_stop_frame),
      .o_stop_empty (o_stop_empty),
      .o_fill_slot  (fill_slot),
      .o_rec_we     (fill_rec_we),
      .o_rec_addr   (fill_rec_addr),
      .o_rec_wdata  (fill_rec_wdata),
      .o_side_we    (fill_side_we),
      .o_side_addr  (fill_side_addr),
      .o_side_wdata (fill_side_wdata),
      .o_head_we    (fill_head_we),
      .o_head_addr  (fill_head_addr),
      .o_head_wdata (fill_head_wdata)
  );

  assign o_desc = desc;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_filling[slot] = (desc[slot].state == SLOT_FILLING);
    end
  end

  // Find head reads outside the slot's geometry
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [BINX_W-1:0] bx;
      logic [BINY_W-1:0] by;
      port_slot[port] = i_req[port].slot;
      bx = i_req[port].addr[BINX_W-1:0];
      by = i_req[port].addr[BINX_W+:BINY_W];
      port_outside[port] = (i_req[port].op == PS_HEAD)
          && (({1'b0, bx} >= bins_across[port_slot[port]])
              || ({1'b0, by} >= bins_down[port_slot[port]]));
    end
  end

  // Decode each offered request into its RAM addresses
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_entry[port].stage.blank = port_outside[port] || slot_filling[port_slot[port]];
      port_entry[port].stage.op = i_req[port].op;
      port_entry[port].stage.slot = port_slot[port];
      port_entry[port].stage.bank = i_req[port].addr[BANK_W-1:0];
      port_entry[port].stage.head_lane = i_req[port].addr[HEAD_LANE_W-1:0];
      port_entry[port].stage.side_lane = i_req[port].addr[SIDE_LANE_W-1:0];
      port_entry[port].head_addr =
          head_address(i_req[port].addr[BINX_W+:BINY_W], i_req[port].addr[BINX_W-1:0]);
      port_entry[port].word = i_req[port].addr[BANK_W+:BANK_ADDR_W];
      port_entry[port].side_addr = SIDE_ADDR_W'(i_req[port].addr[REC_ADDR_W-1:0] >> SIDE_LANE_W);
    end
  end

  // Offer each request to the arbiters in the cycle it arrives. One that is not granted at once
  // waits in a register with a skid entry behind it, and the oldest waiting request is offered
  // first. The ready is the skid's room flop, closed in reset, so no arbitration reaches it, and
  // a request that keeps its grant every cycle still leaves room for the next one.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign o_req_ready[port] = port_room[port];
    assign port_accept[port] = i_req_valid[port] && o_req_ready[port];
    assign port_valid[port]  = port_held[port] || port_accept[port];
    assign port_offer[port]  = port_held[port] ? port_front_r[port] : port_entry[port];

    apv_skid #(
        .WIDTH($bits(entry_t))
    ) u_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(1'b0),
        .o_room (port_room[port]),
        .i_take (port_accept[port] && (port_held[port] || !port_granted[port])),
        .i_data (port_entry[port]),
        .o_valid(port_held[port]),
        .o_data (port_front_r[port]),
        .i_ready(port_held[port] && port_granted[port])
    );

    assign port_r[port]         = port_offer[port].stage;
    assign port_head_addr[port] = port_offer[port].head_addr;
    assign port_word[port]      = port_offer[port].word;
    assign port_side_addr[port] = port_offer[port].side_addr;
  end

  // Request the head array or one record bank. Blank reads take their grant too, which keeps
  // the geometry checks out of the arbitration.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        logic here;
        here = port_valid[port] && (port_r[port].slot == SLOT_W'(slot));
        head_request[slot][port] = here && (port_r[port].op == PS_HEAD);
        for (int bank = 0; bank < BANKS; bank++) begin
          bank_request[slot][bank][port] = here && (port_r[port].op == PS_REC)
              && (port_r[port].bank == BANK_W'(bank));
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_arb
    apv_pstore_arb #(
        .N(PORTS)
    ) u_head_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(head_request[slot]),
        .o_grant  (head_grant[slot])
    );

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      apv_pstore_arb #(
          .N(PORTS)
      ) u_bank_arb (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_request(bank_request[slot][bank]),
          .o_grant  (bank_grant[slot][bank])
      );
    end
  end

  // Collect the grants of each port
  always_comb begin
    port_granted = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      port_granted = port_granted | head_grant[slot];
      for (int bank = 0; bank < BANKS; bank++) begin
        port_granted = port_granted | bank_grant[slot][bank];
      end
    end
  end

  // Route each granted read to its RAM. A slot that started filling meanwhile belongs to the fill
  // path, and the read is answered blank.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int port = 0; port < PORTS; port++) begin
        logic here;
        here = port_granted[port] && !port_r[port].blank && !slot_filling[slot]
            && (port_r[port].slot == SLOT_W'(slot));
        head_select[slot][port] = here && (port_r[port].op == PS_HEAD);
        for (int bank = 0; bank < BANKS; bank++) begin
          bank_select[slot][bank][port] = here && (port_r[port].op == PS_REC)
              && (port_r[port].bank == BANK_W'(bank));
        end
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic                   fill_here;
    logic                   head_en;
    logic                   head_we;
    logic [HEAD_ADDR_W-1:0] head_addr;
    logic                   side_en;
    logic                   side_we;
    logic [SIDE_ADDR_W-1:0] side_addr;

    assign fill_here = slot_filling[slot] && (fill_slot == SLOT_W'(slot));

    // Select the fill path or the one head read of this slot
    always_comb begin
      head_addr = '0;
      for (int port = 0; port < PORTS; port++) begin
        head_addr = head_addr | (head_select[slot][port] ? port_head_addr[port] : '0);
      end
      head_en = |head_select[slot];
      head_we = 1'b0;
      if (fill_here) begin
        head_en   = fill_head_we;
        head_we   = fill_head_we;
        head_addr = fill_head_addr;
      end

      // Keep the RAMs idle in reset, when the fill state is not yet known
      head_en = head_en && i_rst_n;
    end

    // Only the side port reads the side bits, so it needs no arbiter
    always_comb begin
      side_en = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        side_en = side_en || bank_select[slot][bank][SIDE_PORT];
      end
      side_we   = 1'b0;
      side_addr = port_side_addr[SIDE_PORT];
      if (fill_here) begin
        side_en   = fill_side_we;
        side_we   = fill_side_we;
        side_addr = fill_side_addr;
      end
      side_en = side_en && i_rst_n;
    end

    apv_ram_sp #(
        .DEPTH            (HEAD_DEPTH),
        .WIDTH            (HEAD_WORD_W),
        .REGISTERED_INPUTS(1'b1)
    ) u_head_ram (
        .i_clk  (i_clk),
        .i_en   (head_en),
        .i_we   (head_we),
        .i_addr (head_addr),
        .i_wdata(fill_head_wdata),
        .o_rdata(head_rdata[slot])
    );

    apv_ram_sp #(
        .DEPTH            (SIDE_DEPTH),
        .WIDTH            (SIDE_WORD_W),
        .REGISTERED_INPUTS(1'b1)
    ) u_side_ram (
        .i_clk  (i_clk),
        .i_en   (side_en),
        .i_we   (side_we),
        .i_addr (side_addr),
        .i_wdata(fill_side_wdata),
        .o_rdata(side_rdata[slot])
    );

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                   rec_en;
      logic                   rec_we;
      logic [BANK_ADDR_W-1:0] rec_addr;

      // Select the fill path or the one read of this bank
      always_comb begin
        rec_addr = '0;
        for (int port = 0; port < PORTS; port++) begin
          rec_addr = rec_addr | (bank_select[slot][bank][port] ? port_word[port] : '0);
        end
        rec_en = |bank_select[slot][bank];
        rec_we = 1'b0;
        if (fill_here) begin
          rec_en   = fill_rec_we && (fill_rec_addr[BANK_W-1:0] == BANK_W'(bank));
          rec_we   = rec_en;
          rec_addr = fill_rec_addr[BANK_W+:BANK_ADDR_W];
        end
        rec_en = rec_en && i_rst_n;
      end

      apv_ram_sp #(
          .DEPTH            (BANK_DEPTH),
          .WIDTH            (REC_MAIN_W),
          .REGISTERED_INPUTS(1'b1)
      ) u_rec_ram (
          .i_clk  (i_clk),
          .i_en   (rec_en),
          .i_we   (rec_we),
          .i_addr (rec_addr),
          .i_wdata(fill_rec_wdata),
          .o_rdata(rec_rdata[slot][bank])
      );

`ifndef SYNTHESIS
      a_one_bank_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_select[slot][bank]))
      else $error("apv_pstore two reads of one record bank in a cycle");
`endif
    end

`ifndef SYNTHESIS
    a_one_head_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(head_select[slot]))
    else $error("apv_pstore two head reads of one slot in a cycle");

    a_fill_in_filling_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (fill_head_we || fill_rec_we || fill_side_we) && fill_slot == SLOT_W'(slot)
        |-> slot_filling[slot])
    else $error("apv_pstore fill write outside the filling slot");
`endif
  end

  // Carry each read to the cycle its data leaves the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= '0;
      stage3_valid_r <= '0;
      rsp_valid_r    <= '0;
    end else begin
      stage2_valid_r <= port_granted;
      stage3_valid_r <= stage2_valid_r;
      rsp_valid_r    <= stage3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      stage2_r[port]       <= port_r[port];
      stage2_r[port].blank <= port_r[port].blank || slot_filling[port_r[port].slot];
      stage3_r[port]       <= stage2_r[port];
    end
  end

  // Pick the read data of the addressed RAM and extract the packed fields
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic      [HEAD_WORD_W-1:0] head_word;
      logic      [SIDE_WORD_W-1:0] side_word;
      head_t                       head;
      head_t                       pair;
      rec_side_t                   side;
      head_word = head_rdata[stage3_r[port].slot];
      side_word = side_rdata[stage3_r[port].slot];

      // Select the lanes with constant offsets, so that no product is built. The pair is the
      // head of the next bin in the same word, and the last lane of a word has none.
      head = '0;
      pair = '0;
      for (int lane = 0; lane < HEADS_PER_WORD; lane++) begin
        if (stage3_r[port].head_lane == HEAD_LANE_W'(lane)) begin
          head = head_t'(head_word[lane*HEAD_W+:HEAD_W]);
          if (lane < HEADS_PER_WORD - 1) begin
            pair = head_t'(head_word[(lane+1)*HEAD_W+:HEAD_W]);
          end
        end
      end
      side = '0;
      for (int lane = 0; lane < SIDE_PER_WORD; lane++) begin
        if (port == SIDE_PORT && stage3_r[port].side_lane == SIDE_LANE_W'(lane)) begin
          side = rec_side_t'(side_word[lane*SIDE_W+:SIDE_W]);
        end
      end

      rsp_nxt[port]  = '0;
      pair_nxt[port] = '0;
      if (!stage3_r[port].blank) begin
        if (stage3_r[port].op == PS_HEAD) begin
          rsp_nxt[port].head = head;
          pair_nxt[port]     = pair;
        end else begin
          rsp_nxt[port].rec = rec_join(rec_rdata[stage3_r[port].slot][stage3_r[port].bank], side);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r  <= rsp_nxt;
    pair_r <= pair_nxt;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;
  assign o_rsp_pair  = pair_r;

`ifndef SYNTHESIS
  // Elaboration checks of the packing and the pipeline depth, which is the two wrapper stages and
  // the response register, with the request register and its skid entry in front when it waits
  if (SIDE_W * SIDE_PER_WORD != SIDE_WORD_W || HEAD_W * HEADS_PER_WORD > HEAD_WORD_W
      || REC_ADDR_W < SIDE_LANE_W || MAX_PARTICLES % BANKS != 0
      || MAX_PARTICLES > (1 << PART_W) || SIDE_PORT >= PORTS) begin : g_packing_error
    $error("apv_pstore packing parameters do not fit");
  end

  if (PS_READ_LATENCY != 3 || PS_READS_IN_FLIGHT != PS_READ_LATENCY + 2) begin : g_latency_error
    $error("apv_pstore pipeline depth differs from PS_READ_LATENCY");
  end

  logic [PORTS-1:0][7:0] wait_r;
  logic [PORTS-1:0][3:0] outstanding_r;

  // Count the cycles a request waits for its RAM and the reads not yet answered. A read leaves
  // the count at the end of its answer cycle, so the count stays one below the reads in flight.
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!i_rst_n) begin
        wait_r[port]        <= '0;
        outstanding_r[port] <= '0;
      end else begin
        wait_r[port] <= (port_valid[port] && !port_granted[port]) ? wait_r[port] + 1'b1 : '0;
        outstanding_r[port] <= outstanding_r[port] + 4'(port_accept[port]) - 4'(o_rsp_valid[port]);
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_granted[port] |-> ##PS_READ_LATENCY o_rsp_valid[port])
    else $error("apv_pstore response missing PS_READ_LATENCY cycles after a grant");

    a_rsp_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[port] |-> $past(
        port_granted[port], PS_READ_LATENCY
    ))
    else $error("apv_pstore response without a grant PS_READ_LATENCY cycles earlier");

    a_pair_from_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_pair[port] != '0 |-> $past(
        stage3_r[port].op == PS_HEAD && stage3_r[port].head_lane != '1 && !stage3_r[port].blank
    ))
    else $error("apv_pstore pair head sent for a record read or the last bin of a word");

    a_no_ready_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_req_ready[port])
    else $error("apv_pstore port ready in reset or in the first cycle after it");

    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_valid[port] && !port_granted[port] |=> port_held[port] && $stable(
        port_offer[port]
    ))
    else $error("apv_pstore waiting request dropped or changed before its grant");

    a_no_ready_while_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_held[port] && !port_granted[port] && port_accept[port] |=> !o_req_ready[port])
    else $error("apv_pstore port ready with both entries taken");

    // The round-robin arbiters serve a waiting request before any other port gets a second turn
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[port]) < PORTS)
    else $error("apv_pstore request waited more than one turn of the other ports");

    a_outstanding_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(outstanding_r[port]) < PS_READS_IN_FLIGHT)
    else $error("apv_pstore more reads outstanding than the skid and the pipeline hold");
  end
`endif

endmodule
