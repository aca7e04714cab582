// Particle store

module apv_pstore
  import apv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1280,
    parameter int unsigned MAX_HEIGHT = 1024,
    parameter int unsigned MAX_PARTICLES = 8192,
    parameter int unsigned PORTS = 3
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
    output ps_rsp_t [PORTS-1:0] o_rsp
);

  localparam int unsigned MAX_BINS_X = MAX_WIDTH / 16;
  localparam int unsigned MAX_BINS_Y = MAX_HEIGHT / 16;
  localparam int unsigned HEAD_DEPTH = MAX_BINS_X * MAX_BINS_Y;
  localparam int unsigned HEAD_ADDR_W = (HEAD_DEPTH > 1) ? $clog2(HEAD_DEPTH) : 1;
  localparam int unsigned REC_ADDR_W = (MAX_PARTICLES > 1) ? $clog2(MAX_PARTICLES) : 1;
  localparam int unsigned ACROSS_W = BINX_W + 1;
  localparam int unsigned DOWN_W = BINY_W + 1;
  localparam int unsigned REC_W = $bits(prec_t);
  localparam int unsigned HEAD_W = $bits(head_t);

  // RAM numbering, three arrays per slot
  localparam int unsigned ARRAYS = 3;
  localparam int unsigned ARRAY_HEAD = 0;
  localparam int unsigned ARRAY_REC = 1;
  localparam int unsigned ARRAY_LINK = 2;
  localparam int unsigned RAMS = SLOTS * ARRAYS;

  // Fill path
  slot_desc_t [      SLOTS-1:0]                  desc;
  logic       [      SLOTS-1:0][   ACROSS_W-1:0] bins_across;
  logic       [      SLOTS-1:0][     DOWN_W-1:0] bins_down;
  logic       [      SLOTS-1:0]                  slot_filling;
  logic       [     SLOT_W-1:0]                  fill_slot;
  logic                                          fill_rec_we;
  logic       [ REC_ADDR_W-1:0]                  fill_rec_addr;
  prec_t                                         fill_rec_wdata;
  logic                                          fill_head_we;
  logic       [HEAD_ADDR_W-1:0]                  fill_head_addr;
  head_t                                         fill_head_wdata;

  // Port decode and arbitration
  logic       [      PORTS-1:0][     SLOT_W-1:0] port_slot;
  logic       [      PORTS-1:0][            1:0] port_array;
  logic       [      PORTS-1:0]                  port_outside;
  logic       [      PORTS-1:0]                  port_needs_ram;
  logic       [      PORTS-1:0]                  port_granted;
  logic       [      PORTS-1:0]                  port_accept;
  logic       [      PORTS-1:0][HEAD_ADDR_W-1:0] port_head_addr;
  logic       [      PORTS-1:0][ REC_ADDR_W-1:0] port_rec_addr;
  logic       [       RAMS-1:0][      PORTS-1:0] ram_request;
  logic       [       RAMS-1:0][      PORTS-1:0] ram_grant;

  // Read data and response pipeline
  head_t      [      SLOTS-1:0]                  head_rdata;
  prec_t      [      SLOTS-1:0]                  rec_rdata;
  logic       [      SLOTS-1:0]                  link_rdata;
  logic       [      PORTS-1:0]                  rsp1_valid_r;
  ps_op_e     [      PORTS-1:0]                  rsp1_op_r;
  logic       [      PORTS-1:0][     SLOT_W-1:0] rsp1_slot_r;
  logic       [      PORTS-1:0]                  rsp1_outside_r;
  ps_rsp_t    [      PORTS-1:0]                  rsp_nxt;
  logic       [      PORTS-1:0]                  rsp_valid_r;
  ps_rsp_t    [      PORTS-1:0]                  rsp_r;

  // Bin row times the bins across the largest frame, as shifted copies of the row
  function automatic logic [HEAD_ADDR_W-1:0] bin_address(input logic [BINY_W-1:0] by,
                                                         input logic [BINX_W-1:0] bx);
    logic [HEAD_ADDR_W-1:0] sum;
    sum = HEAD_ADDR_W'(bx);
    for (int bit_index = 0; bit_index < BINX_W + 1; bit_index++) begin
      if (((MAX_BINS_X >> bit_index) & 1) != 0) begin
        sum = sum + (HEAD_ADDR_W'(by) << bit_index);
      end
    end
    return sum;
  endfunction

  apv_pstore_fill #(
      .MAX_WIDTH    (MAX_WIDTH),
      .MAX_HEIGHT   (MAX_HEIGHT),
      .MAX_PARTICLES(MAX_PARTICLES)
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

  // Decode the requests
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [BINX_W-1:0] bx;
      logic [BINY_W-1:0] by;
      bx = i_req[port].addr[BINX_W-1:0];
      by = i_req[port].addr[BINX_W+:BINY_W];
      port_slot[port] = i_req[port].slot;
      case (i_req[port].op)
        PS_HEAD: port_array[port] = 2'(ARRAY_HEAD);
        PS_REC:  port_array[port] = 2'(ARRAY_REC);
        default: port_array[port] = 2'(ARRAY_LINK);
      endcase

      // Bins outside the slot's geometry never reach the RAM
      port_outside[port] = (i_req[port].op == PS_HEAD)
          && (({1'b0, bx} >= bins_across[port_slot[port]])
              || ({1'b0, by} >= bins_down[port_slot[port]]));

      // The filling slot belongs to the fill path, so its requests are answered without a read
      port_needs_ram[port] = i_req_valid[port] && !slot_filling[port_slot[port]]
          && !port_outside[port];

      port_head_addr[port] = bin_address(by, bx);
      port_rec_addr[port] = i_req[port].addr[REC_ADDR_W-1:0];
    end
  end

  // Gather requests per RAM
  always_comb begin
    ram_request = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int array = 0; array < ARRAYS; array++) begin
          if (port_needs_ram[port] && (port_slot[port] == SLOT_W'(slot))
              && (port_array[port] == 2'(array))) begin
            ram_request[slot*ARRAYS+array][port] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar ram = 0; ram < RAMS; ram++) begin : g_arb
    apv_pstore_arb #(
        .N(PORTS)
    ) u_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(ram_request[ram]),
        .o_grant  (ram_grant[ram])
    );
  end

  // Accept granted requests and those that need no RAM
  always_comb begin
    port_granted = '0;
    for (int ram = 0; ram < RAMS; ram++) begin
      port_granted = port_granted | ram_grant[ram];
    end
    for (int port = 0; port < PORTS; port++) begin
      o_req_ready[port] = i_rst_n && (!port_needs_ram[port] || port_granted[port]);
      port_accept[port] = i_req_valid[port] && o_req_ready[port];
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic                   head_en;
    logic                   head_we;
    logic [HEAD_ADDR_W-1:0] head_addr;
    logic                   rec_en;
    logic                   rec_we;
    logic [ REC_ADDR_W-1:0] rec_addr;
    logic                   link_en;
    logic                   link_we;
    logic [ REC_ADDR_W-1:0] link_addr;
    logic                   link_wdata;
    logic                   fill_here;

    assign fill_here = (fill_slot == SLOT_W'(slot)) && slot_filling[slot];

    // Select the fill path or the granted port
    always_comb begin
      head_en    = fill_head_we && fill_here;
      head_we    = head_en;
      head_addr  = fill_head_addr;
      rec_en     = fill_rec_we && fill_here;
      rec_we     = rec_en;
      rec_addr   = fill_rec_addr;
      link_en    = rec_en;
      link_we    = rec_en;
      link_addr  = fill_rec_addr;
      link_wdata = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (ram_grant[slot*ARRAYS+ARRAY_HEAD][port]) begin
          head_en   = 1'b1;
          head_addr = port_head_addr[port];
        end
        if (ram_grant[slot*ARRAYS+ARRAY_REC][port]) begin
          rec_en   = 1'b1;
          rec_addr = port_rec_addr[port];
        end
        if (ram_grant[slot*ARRAYS+ARRAY_LINK][port]) begin
          link_en    = 1'b1;
          link_we    = (i_req[port].op == PS_SET);
          link_addr  = port_rec_addr[port];
          link_wdata = 1'b1;
        end
      end
    end

    apv_ram_sp #(
        .DEPTH(HEAD_DEPTH),
        .WIDTH(HEAD_W)
    ) u_head_ram (
        .i_clk  (i_clk),
        .i_en   (head_en),
        .i_we   (head_we),
        .i_addr (head_addr),
        .i_wdata(fill_head_wdata),
        .o_rdata(head_rdata[slot])
    );

    apv_ram_sp #(
        .DEPTH(MAX_PARTICLES),
        .WIDTH(REC_W)
    ) u_rec_ram (
        .i_clk  (i_clk),
        .i_en   (rec_en),
        .i_we   (rec_we),
        .i_addr (rec_addr),
        .i_wdata(fill_rec_wdata),
        .o_rdata(rec_rdata[slot])
    );

    apv_ram_sp #(
        .DEPTH(MAX_PARTICLES),
        .WIDTH(1)
    ) u_link_ram (
        .i_clk  (i_clk),
        .i_en   (link_en),
        .i_we   (link_we),
        .i_addr (link_addr),
        .i_wdata(link_wdata),
        .o_rdata(link_rdata[slot])
    );

`ifndef SYNTHESIS
    a_fill_owns_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_filling[slot] |-> (ram_grant[slot*ARRAYS+:ARRAYS] == '0))
    else $error("apv_pstore port granted a RAM of the filling slot");
`endif
  end

  // Register the request for the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp1_valid_r <= '0;
      rsp_valid_r  <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        rsp1_valid_r[port] <= port_accept[port] && (i_req[port].op != PS_SET);
      end
      rsp_valid_r <= rsp1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      rsp1_op_r[port]      <= i_req[port].op;
      rsp1_slot_r[port]    <= i_req[port].slot;
      rsp1_outside_r[port] <= port_outside[port];
    end
  end

  // Pick the read data of the addressed slot
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      rsp_nxt[port] = '0;
      case (rsp1_op_r[port])
        PS_HEAD: begin
          if (!rsp1_outside_r[port]) begin
            rsp_nxt[port].head = head_rdata[rsp1_slot_r[port]];
          end
        end
        PS_REC:    rsp_nxt[port].rec = rec_rdata[rsp1_slot_r[port]];
        PS_LINKED: rsp_nxt[port].linked = link_rdata[rsp1_slot_r[port]];
        default:   rsp_nxt[port] = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_r <= rsp_nxt;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

`ifndef SYNTHESIS
  logic    [PORTS-1:0] set_last_r;
  ps_req_t [PORTS-1:0] set_req_r;
  logic    [PORTS-1:0] set_seen;

  // Remember the sets of the last cycle that reached a RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_last_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        set_last_r[port] <= port_accept[port] && port_needs_ram[port] && (i_req[port].op == PS_SET);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    set_req_r <= i_req;
  end

  // Find a linked read of the address that a set wrote in the cycle before
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      set_seen[port] = 1'b0;
      for (int other = 0; other < PORTS; other++) begin
        if (set_last_r[other] && (set_req_r[other].slot == i_req[port].slot)
            && (set_req_r[other].addr[REC_ADDR_W-1:0] == port_rec_addr[port])) begin
          set_seen[port] = 1'b1;
        end
      end
      set_seen[port] = set_seen[port] && port_accept[port] && port_needs_ram[port]
          && (i_req[port].op == PS_LINKED);
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    a_set_visible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) set_seen[port] |-> ##2 o_rsp[port].linked)
    else $error("apv_pstore linked read missed the set of the cycle before");

    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_accept[port] && (i_req[port].op != PS_SET) |-> ##2 o_rsp_valid[port])
    else $error("apv_pstore response missing two cycles after a read");

    a_rsp_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[port] |-> $past(
        port_accept[port] && (i_req[port].op != PS_SET), 2
    ))
    else $error("apv_pstore response without a read two cycles earlier");

  end
`endif

endmodule
