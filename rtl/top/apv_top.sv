// Arua-PTV top level

module apv_top
  import apv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1280,
    parameter int unsigned MAX_HEIGHT = 1024,
    parameter int unsigned MAX_PARTICLES = 8192,
    parameter int unsigned MAX_TRACKS = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sensor stream
    input  logic                   i_pix_tvalid,
    output logic                   o_pix_tready,
    input  logic [LANES*PIX_W-1:0] i_pix_tdata,
    input  logic                   i_pix_tuser,
    input  logic                   i_pix_tlast,

    // Record stream
    output logic        o_rec_tvalid,
    input  logic        i_rec_tready,
    output logic [63:0] o_rec_tdata,
    output logic        o_rec_tlast,

    // Register interface
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    output logic o_irq
);

  // Store ports: search lanes 0 and 1 on frame k+1, then on frame k+2, then apv_tracks
  localparam int unsigned SEARCH_PORTS = 4;
  localparam int unsigned PS_PORTS = SEARCH_PORTS + 1;
  localparam int unsigned TRACKS_PORT = SEARCH_PORTS;

  // Configuration
  cfg_t                       cfg_next;
  logic                       run_stop;
  logic                       frame_room;

  // Detection path
  logic                       cells_valid;
  cells_t                     cells;
  eval_ctx_t   [         1:0] eval_ctx;
  logic        [         1:0] entry_valid;
  fifo_entry_t [         1:0] entry;
  logic                       fit_valid;
  logic                       fit_ready;
  fit_out_t                   fit_out;

  // Particle store
  slot_desc_t  [   SLOTS-1:0] desc;
  logic                       close_valid;
  logic        [  SLOT_W-1:0] close_slot;
  logic                       stop_valid;
  logic        [ FRAME_W-1:0] stop_frame;
  logic                       stop_empty;
  logic        [PS_PORTS-1:0] ps_req_valid;
  logic        [PS_PORTS-1:0] ps_req_ready;
  ps_req_t     [PS_PORTS-1:0] ps_req;
  logic        [PS_PORTS-1:0] ps_rsp_valid;
  ps_rsp_t     [PS_PORTS-1:0] ps_rsp;
  head_t       [PS_PORTS-1:0] ps_rsp_pair;
  logic                       unused_pair;

  // Linking
  link_ctx_t                  link_ctx;
  logic                       job_valid;
  logic                       job_ready;
  job_t                       job;
  logic                       claim_valid;
  logic                       claim_ready;
  claim_t                     claim;
  logic                       search_abort;
  logic                       search_idle;
  logic                       clear_valid;
  logic        [ COUNT_W-1:0] clear_count;
  logic                       clear_done;
  logic                       claim_applied;
  logic        [ COUNT_W-1:0] held_count;
  logic                       lookup_valid;
  logic                       lookup_ready;
  lookup_req_t                lookup;
  logic                       lookup_rsp_valid;
  lookup_rsp_t                lookup_rsp;

  // Counters
  stat_evt_t                  stat_ingest;
  stat_evt_t                  stat_fit;
  stat_evt_t                  stat_tracks;
  stat_evt_t                  stat;
  logic        [ COUNT_W-1:0] live_tracks;
  logic                       link_perf_valid;
  link_perf_t                 link_perf;

  assign stat = stat_ingest | stat_fit | stat_tracks;

  apv_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_cfg_next       (cfg_next),
      .i_stat           (stat),
      .i_live_tracks    (live_tracks),
      .i_link_perf_valid(link_perf_valid),
      .i_link_perf      (link_perf),
      .o_irq            (o_irq)
  );

  apv_ingest #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_ingest (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pix_tvalid (i_pix_tvalid),
      .o_pix_tready (o_pix_tready),
      .i_pix_tdata  (i_pix_tdata),
      .i_pix_tuser  (i_pix_tuser),
      .i_pix_tlast  (i_pix_tlast),
      .i_cfg_next   (cfg_next),
      .i_frame_room (frame_room),
      .o_stop       (run_stop),
      .o_cells_valid(cells_valid),
      .o_cells      (cells),
      .o_eval_ctx   (eval_ctx),
      .o_stat       (stat_ingest)
  );

  apv_detect #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_detect (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cells_valid(cells_valid),
      .i_cells      (cells),
      .i_eval_ctx   (eval_ctx),
      .i_stop       (run_stop),
      .o_entry_valid(entry_valid),
      .o_entry      (entry)
  );

  apv_fit #(
      .MAX_PARTICLES(MAX_PARTICLES)
  ) u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .o_out_valid  (fit_valid),
      .i_out_ready  (fit_ready),
      .o_out        (fit_out),
      .o_stat       (stat_fit),
      .o_frame_room (frame_room)
  );

  apv_pstore #(
      .MAX_WIDTH    (MAX_WIDTH),
      .MAX_HEIGHT   (MAX_HEIGHT),
      .MAX_PARTICLES(MAX_PARTICLES),
      .PORTS        (PS_PORTS)
  ) u_pstore (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_in_valid   (fit_valid),
      .o_in_ready   (fit_ready),
      .i_in         (fit_out),
      .o_desc       (desc),
      .o_close_valid(close_valid),
      .o_close_slot (close_slot),
      .o_stop_valid (stop_valid),
      .o_stop_frame (stop_frame),
      .o_stop_empty (stop_empty),
      .i_req_valid  (ps_req_valid),
      .o_req_ready  (ps_req_ready),
      .i_req        (ps_req),
      .o_rsp_valid  (ps_rsp_valid),
      .o_rsp        (ps_rsp),
      .o_rsp_pair   (ps_rsp_pair)
  );

  // The tracks walk their bins one head at a time and take no pair
  assign unused_pair = ^ps_rsp_pair[TRACKS_PORT];

  apv_search #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_search (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (link_ctx),
      .i_abort       (search_abort),
      .o_idle        (search_idle),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job         (job),
      .o_claim_valid (claim_valid),
      .i_claim_ready (claim_ready),
      .o_claim       (claim),
      .o_ps_req_valid(ps_req_valid[SEARCH_PORTS-1:0]),
      .i_ps_req_ready(ps_req_ready[SEARCH_PORTS-1:0]),
      .o_ps_req      (ps_req[SEARCH_PORTS-1:0]),
      .i_ps_rsp_valid(ps_rsp_valid[SEARCH_PORTS-1:0]),
      .i_ps_rsp      (ps_rsp[SEARCH_PORTS-1:0]),
      .i_ps_rsp_pair (ps_rsp_pair[SEARCH_PORTS-1:0])
  );

  apv_assign #(
      .MAX_TRACKS   (MAX_TRACKS),
      .MAX_PARTICLES(MAX_PARTICLES)
  ) u_assign (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (search_abort),
      .i_clear_valid     (clear_valid),
      .i_clear_count     (clear_count),
      .o_clear_done      (clear_done),
      .i_claim_valid     (claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim           (claim),
      .o_applied         (claim_applied),
      .o_held_count      (held_count),
      .i_lookup_valid    (lookup_valid),
      .o_lookup_ready    (lookup_ready),
      .i_lookup          (lookup),
      .o_lookup_rsp_valid(lookup_rsp_valid),
      .o_lookup_rsp      (lookup_rsp)
  );

  apv_tracks #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_TRACKS(MAX_TRACKS)
  ) u_tracks (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc            (desc),
      .i_close_valid     (close_valid),
      .i_close_slot      (close_slot),
      .i_stop_valid      (stop_valid),
      .i_stop_frame      (stop_frame),
      .i_stop_empty      (stop_empty),
      .o_ctx             (link_ctx),
      .o_search_abort    (search_abort),
      .i_search_idle     (search_idle),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_clear_valid     (clear_valid),
      .o_clear_count     (clear_count),
      .i_clear_done      (clear_done),
      .i_claim_applied   (claim_applied),
      .i_held_count      (held_count),
      .o_lookup_valid    (lookup_valid),
      .i_lookup_ready    (lookup_ready),
      .o_lookup          (lookup),
      .i_lookup_rsp_valid(lookup_rsp_valid),
      .i_lookup_rsp      (lookup_rsp),
      .o_ps_req_valid    (ps_req_valid[TRACKS_PORT]),
      .i_ps_req_ready    (ps_req_ready[TRACKS_PORT]),
      .o_ps_req          (ps_req[TRACKS_PORT]),
      .i_ps_rsp_valid    (ps_rsp_valid[TRACKS_PORT]),
      .i_ps_rsp          (ps_rsp[TRACKS_PORT]),
      .o_rec_tvalid      (o_rec_tvalid),
      .i_rec_tready      (i_rec_tready),
      .o_rec_tdata       (o_rec_tdata),
      .o_rec_tlast       (o_rec_tlast),
      .o_stat            (stat_tracks),
      .o_live_tracks     (live_tracks),
      .o_link_perf_valid (link_perf_valid),
      .o_link_perf       (link_perf)
  );

`ifndef SYNTHESIS
  stat_evt_t ingest_fields;
  stat_evt_t fit_fields;
  stat_evt_t tracks_fields;

  // Name the counter events of each unit, because the merge above is a plain OR
  always_comb begin
    ingest_fields = '0;
    ingest_fields.frame = 1'b1;
    ingest_fields.input_error = 1'b1;
    fit_fields = '0;
    fit_fields.peaks = '1;
    fit_fields.drop_fifo = '1;
    fit_fields.drop_cap = 1'b1;
    tracks_fields = ~(ingest_fields | fit_fields);
  end

  a_stat_own_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((stat_ingest & ~ingest_fields) == '0) && ((stat_fit & ~fit_fields) == '0) &&
      ((stat_tracks & ~tracks_fields) == '0))
  else $error("apv_top a unit drives a counter event of another unit");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pix_tready && !o_rec_tvalid &&
      !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid)
  else $error("apv_top a port accepts or offers a transfer in reset");

  a_pixels_always_taken :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> o_pix_tready)
  else $error("apv_top sensor stream held back outside reset");
`endif

endmodule
