// Register block testbench

`timescale 1ns / 1ps

module apv_regs_tb;
  import apv_pkg::*;

  parameter int unsigned MAX_WIDTH = 1280;
  parameter int unsigned MAX_HEIGHT = 1024;
  parameter int unsigned RANDOM_OPS = 4000;
  parameter int unsigned WATCHDOG_CYCLES = 400000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] COUNT_TOP = 32'hFFFF_FFFF;

  // Register offsets
  localparam logic [7:0] ADDR_ID = 8'h00;
  localparam logic [7:0] ADDR_CTRL = 8'h04;
  localparam logic [7:0] ADDR_GEOM0 = 8'h08;
  localparam logic [7:0] ADDR_GEOM1 = 8'h0C;
  localparam logic [7:0] ADDR_DETECT0 = 8'h10;
  localparam logic [7:0] ADDR_DETECT1 = 8'h14;
  localparam logic [7:0] ADDR_LINK0 = 8'h18;
  localparam logic [7:0] ADDR_LINK1 = 8'h1C;
  localparam logic [7:0] ADDR_IRQ_STATUS = 8'h20;
  localparam logic [7:0] ADDR_IRQ_ENABLE = 8'h24;
  localparam logic [7:0] ADDR_STAT_CLEAR = 8'h28;
  localparam logic [7:0] ADDR_STAT_TRACKS = 8'h48;
  localparam logic [7:0] ADDR_LINK_CYCLES = 8'h70;
  localparam logic [7:0] ADDR_LINK_MAX = 8'h84;
  localparam logic [7:0] ADDR_STAT_ACCT_LOST = 8'h88;

  // Counters in register order, then the linking figures
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned LINK_FIGURES = 6;
  localparam logic [7:0] COUNTER_ADDR[COUNTERS] = '{
      8'h40,
      8'h44,
      8'h4C,
      8'h50,
      8'h54,
      8'h58,
      8'h5C,
      8'h60,
      8'h64,
      8'h68,
      8'h6C,
      8'h88
  };
  localparam string COUNTER_NAME[COUNTERS] = '{
      "STAT_FRAMES",
      "STAT_PEAKS",
      "STAT_BORN",
      "STAT_ENDED",
      "STAT_DROP_FIFO",
      "STAT_DROP_CAP",
      "STAT_DROP_LINK",
      "STAT_DROP_TABLE",
      "STAT_LATE",
      "STAT_INPUT_ERR",
      "STAT_DROP_LATE",
      "STAT_ACCT_LOST"
  };

  // Scenarios that the run must reach
  typedef enum int unsigned {
    COVER_CLEAR_WITH_EVENT,
    COVER_CLEAR_WITH_LINKING,
    COVER_STATUS_CLEAR_WITH_EVENT,
    COVER_COUNTER_READ_WITH_EVENT,
    COVER_READ_WITH_WRITE,
    COVER_FIGURE_READ_WITH_LINKING,
    COVER_COUNTER_HELD_AT_TOP,
    COVER_COUNTER_STEPS_OVER_TOP,
    COVER_FIGURES_AT_TOP,
    COVER_MAXIMUM_KEPT,
    COVER_IRQ_BY_ENABLE,
    COVER_IRQ_DROPPED_BY_CLEAR,
    COVER_WRITE_SLVERR,
    COVER_READ_SLVERR,
    COVER_SPLIT_WRITE,
    COVER_RESPONSE_HELD,
    COVER_ADDRESS_WAITS,
    COVER_DATA_WAITS,
    COVER_WRITE_BEHIND_RESPONSE,
    COVER_READ_BEHIND_RESPONSE,
    COVER_RESET_IN_FLIGHT,
    COVER_RESET_BETWEEN_BEATS,
    COVER_WRITE_AT_RESET_EDGE,
    COVER_READ_AT_RESET_EDGE,
    COVER_FIRST_CYCLE_ACCESS,
    COVERS
  } cover_e;

  localparam string COVER_NAME[COVERS] = '{
      "clear with a counter event",
      "clear with a finished linking",
      "status clear with its own event",
      "counter read with its own event",
      "read with a write to the same register",
      "linking figure read with a finished linking",
      "counter held at the top by an event",
      "counter stepping over the top",
      "linking figures at the top",
      "maximum kept over a shorter linking",
      "interrupt raised by an enable write",
      "interrupt dropped by a status clear",
      "write answered SLVERR",
      "read answered SLVERR",
      "address and data accepted in different cycles",
      "response held by the master",
      "second address offered before the data",
      "second data offered before the address",
      "write offered while BVALID waits",
      "read offered while RVALID waits",
      "reset with a transfer in flight",
      "reset between the beats of a write",
      "write taken at the first edge of reset",
      "read taken at the first edge of reset",
      "access offered in the first cycle after reset"
  };

  typedef enum int unsigned {
    HOLD_NONE,
    HOLD_TO_WRITE,
    HOLD_TO_READ
  } hold_e;

  typedef struct {
    logic [7:0]  addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          immediate;
  } write_t;

  typedef struct {
    logic [7:0] addr;
    bit         immediate;
  } read_t;

  typedef struct {
    logic [7:0]  offset;
    logic [31:0] data;
    logic [31:0] other;
    logic [1:0]  resp;
  } expected_read_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         awvalid = 1'b0;
  logic                         awready;
  logic       [AXIL_ADDR_W-1:0] awaddr = '0;
  logic       [            2:0] awprot = '0;
  logic                         wvalid = 1'b0;
  logic                         wready;
  logic       [           31:0] wdata = '0;
  logic       [            3:0] wstrb = '0;
  logic                         bvalid;
  logic                         bready = 1'b0;
  logic       [            1:0] bresp;
  logic                         arvalid = 1'b0;
  logic                         arready;
  logic       [AXIL_ADDR_W-1:0] araddr = '0;
  logic       [            2:0] arprot = '0;
  logic                         rvalid;
  logic                         rready = 1'b0;
  logic       [           31:0] rdata;
  logic       [            1:0] rresp;
  cfg_t                         cfg_next;
  stat_evt_t                    stat = '0;
  logic       [    COUNT_W-1:0] live_tracks = '0;
  logic                         link_perf_valid = 1'b0;
  link_perf_t                   link_perf = '0;
  logic                         irq;

  apv_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_awaddr    (awaddr),
      .i_axil_awprot    (awprot),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .i_axil_araddr    (araddr),
      .i_axil_arprot    (arprot),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_cfg_next       (cfg_next),
      .i_stat           (stat),
      .i_live_tracks    (live_tracks),
      .i_link_perf_valid(link_perf_valid),
      .i_link_perf      (link_perf),
      .o_irq            (irq)
  );

  always #1 clk = !clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned cover_hits[COVERS];
  string profile = "steady_host";

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("apv_regs_tb: ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Register map as written in the interface specification
  function automatic bit is_config(logic [7:0] offset);
    return offset inside {ADDR_CTRL, ADDR_GEOM0, ADDR_GEOM1, ADDR_DETECT0, ADDR_DETECT1, ADDR_LINK0,
                          ADDR_LINK1};
  endfunction

  function automatic int counter_index(logic [7:0] offset);
    for (int i = 0; i < COUNTERS; i++) if (COUNTER_ADDR[i] == offset) return i;
    return -1;
  endfunction

  function automatic int figure_index(logic [7:0] offset);
    if (offset >= ADDR_LINK_CYCLES && offset <= ADDR_LINK_MAX)
      return (offset - ADDR_LINK_CYCLES) / 4;
    return -1;
  endfunction

  function automatic bit is_mapped(logic [7:0] offset);
    return offset <= ADDR_STAT_CLEAR || (offset >= 8'h40 && offset <= ADDR_STAT_ACCT_LOST);
  endfunction

  function automatic logic [31:0] config_mask(logic [7:0] offset);
    case (offset)
      ADDR_CTRL:    return 32'h0000_0001;
      ADDR_GEOM0:   return 32'h07FF_07FF;
      ADDR_GEOM1:   return 32'h0000_03FF;
      ADDR_DETECT0: return 32'h03FF_0031;
      ADDR_DETECT1: return 32'h007F_7F7F;
      ADDR_LINK0:   return 32'h007F_7F7F;
      ADDR_LINK1:   return 32'h0000_0307;
      default:      return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] config_reset(logic [7:0] offset);
    case (offset)
      ADDR_GEOM0:   return {5'd0, 11'd1024, 5'd0, 11'd1280};
      ADDR_GEOM1:   return 32'd64;
      ADDR_DETECT0: return {6'd0, 10'd24, 10'd0, 2'd2, 3'd0, 1'b1};
      ADDR_DETECT1: return 32'h0014_100C;
      ADDR_LINK0:   return 32'h0022_0A14;
      ADDR_LINK1:   return {22'd0, 2'd1, 5'd0, 3'd4};
      default:      return 32'h0;
    endcase
  endfunction

  // A radius with an exponent above 2 becomes 7.5 pixels
  function automatic logic [6:0] correct_radius(logic [6:0] code);
    return ($signed(code[6:3]) > 2) ? 7'h17 : code;
  endfunction

  // A birth radius above 24 pixels becomes 24 pixels
  function automatic logic [6:0] correct_birth_radius(logic [6:0] code);
    if ($signed(code[6:3]) > 4 || ($signed(code[6:3]) == 4 && code[2:0] > 3'd4)) return 7'h24;
    return code;
  endfunction

  function automatic logic [31:0] correct(logic [7:0] offset, logic [31:0] value);
    logic [31:0] word;
    int unsigned width;
    int unsigned height;
    int unsigned candidates;
    word = value & config_mask(offset);
    case (offset)
      ADDR_GEOM0: begin
        width  = int'(word[10:2]) * 4;
        height = int'(word[26:16]);
        if (width < 64) width = 64;
        if (width > MAX_WIDTH) width = MAX_WIDTH;
        if (height < 16) height = 16;
        if (height > MAX_HEIGHT) height = MAX_HEIGHT;
        word[10:0]  = 11'(width);
        word[26:16] = 11'(height);
      end
      ADDR_LINK0: begin
        word[6:0]   = correct_radius(word[6:0]);
        word[14:8]  = correct_radius(word[14:8]);
        word[22:16] = correct_birth_radius(word[22:16]);
      end
      ADDR_LINK1: begin
        candidates = int'(word[2:0]);
        if (candidates == 0) candidates = 1;
        if (candidates > 4) candidates = 4;
        word[2:0] = 3'(candidates);
      end
      default: ;
    endcase
    return word;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic string register_name(logic [7:0] offset);
    if (counter_index(offset) >= 0) return COUNTER_NAME[counter_index(offset)];
    return $sformatf("0x%02h", offset);
  endfunction

  // Each event field counts into the counter of the same name, drop_unlinked into STAT_DROP_LINK
  function automatic int unsigned event_steps(stat_evt_t value, int index);
    case (index)
      0:       return int'(value.frame);
      1:       return int'(value.peaks);
      2:       return int'(value.born);
      3:       return int'(value.ended);
      4:       return int'(value.drop_fifo);
      5:       return int'(value.drop_cap);
      6:       return int'(value.drop_unlinked);
      7:       return int'(value.drop_table);
      8:       return int'(value.late);
      9:       return int'(value.input_error);
      10:      return int'(value.drop_late);
      default: return int'(value.acct_lost);
    endcase
  endfunction

  function automatic logic [4:0] event_status(stat_evt_t value);
    logic [4:0] bits;
    bits[0] = value.batch_done;
    bits[1] = (value.drop_fifo != 2'd0) || value.drop_cap || value.drop_unlinked ||
        value.drop_table || value.drop_late;
    bits[2] = value.late;
    bits[3] = value.input_error;
    bits[4] = value.acct_lost;
    return bits;
  endfunction

  // Reference state, as it stands during the current cycle
  logic [31:0] ref_config       [logic          [7:0]];
  logic [ 4:0] ref_status;
  logic [ 4:0] ref_enable;
  logic [31:0] ref_count        [    COUNTERS];
  logic [31:0] ref_figure       [LINK_FIGURES];
  bit          ref_known = 1'b0;

  task automatic reference_reset();
    for (int offset = 4; offset <= 8'h1C; offset += 4)
      ref_config[8'(offset)] = config_reset(8'(offset));
    ref_status = '0;
    ref_enable = '0;
    foreach (ref_count[i]) ref_count[i] = '0;
    foreach (ref_figure[i]) ref_figure[i] = '0;
    ref_known = 1'b1;
  endtask

  function automatic logic [31:0] reference_read(logic [7:0] offset, logic [COUNT_W-1:0] live);
    if (offset == ADDR_ID) return APV_ID_VALUE;
    if (is_config(offset)) return ref_config[offset];
    if (offset == ADDR_IRQ_STATUS) return 32'(ref_status);
    if (offset == ADDR_IRQ_ENABLE) return 32'(ref_enable);
    if (offset == ADDR_STAT_TRACKS) return 32'(live);
    if (counter_index(offset) >= 0) return ref_count[counter_index(offset)];
    if (figure_index(offset) >= 0) return ref_figure[figure_index(offset)];
    return 32'h0;
  endfunction

  function automatic cfg_t reference_cfg();
    cfg_t value;
    value.run                = ref_config[ADDR_CTRL][0];
    value.geom.width         = ref_config[ADDR_GEOM0][10:0];
    value.geom.height        = ref_config[ADDR_GEOM0][26:16];
    value.geom.black         = ref_config[ADDR_GEOM1][9:0];
    value.detect.ref16       = ref_config[ADDR_DETECT0][0];
    value.detect.guard       = ref_config[ADDR_DETECT0][5:4];
    value.detect.min_amp     = ref_config[ADDR_DETECT0][25:16];
    value.detect.censor      = ref_config[ADDR_DETECT1][6:0];
    value.detect.edge_factor = ref_config[ADDR_DETECT1][14:8];
    value.detect.k           = ref_config[ADDR_DETECT1][22:16];
    value.link.r1            = ref_config[ADDR_LINK0][6:0];
    value.link.r2            = ref_config[ADDR_LINK0][14:8];
    value.link.rb            = ref_config[ADDR_LINK0][22:16];
    value.link.max_cand      = ref_config[ADDR_LINK1][2:0];
    value.link.gap           = ref_config[ADDR_LINK1][9:8];
    return value;
  endfunction

  // Traffic profile, picked by the name of the seed
  int unsigned valid_rate = 70;
  int unsigned ready_rate = 80;
  int unsigned event_rate = 15;
  int unsigned perf_rate = 3;

  task automatic set_profile(string name);
    case (name)
      "steady_host": begin
        valid_rate = 70;
        ready_rate = 80;
        event_rate = 15;
        perf_rate  = 3;
      end
      "slow_host": begin
        valid_rate = 35;
        ready_rate = 20;
        event_rate = 8;
        perf_rate  = 2;
      end
      "event_storm": begin
        valid_rate = 95;
        ready_rate = 90;
        event_rate = 60;
        perf_rate  = 25;
      end
      default: begin
        $display("apv_regs_tb: ERROR unknown profile %s", name);
        errors++;
      end
    endcase
  endtask

  // Master and event driver state
  write_t      aw_queue               [$];
  write_t      w_queue                [$];
  read_t       ar_queue               [$];
  stat_evt_t   event_queue            [$];
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;
  int unsigned aw_accepted = 0;
  int unsigned w_accepted = 0;
  int unsigned reset_cycles_left = 4;
  bit          probe_armed = 1'b0;
  bit          reset_offer = 1'b0;
  bit          events_on = 1'b0;
  bit          perf_on = 1'b0;
  hold_e       hold_mode = HOLD_NONE;
  stat_evt_t   held_stat = '0;
  bit          held_perf_valid = 1'b0;
  link_perf_t  held_perf = '0;

  function automatic stat_evt_t random_events(int unsigned percent);
    stat_evt_t value;
    value               = '0;
    value.frame         = chance(percent);
    value.input_error   = chance(percent);
    value.peaks         = chance(percent) ? 2'($urandom_range(1, 3)) : 2'd0;
    value.drop_fifo     = chance(percent) ? 2'($urandom_range(1, 3)) : 2'd0;
    value.drop_cap      = chance(percent);
    value.born          = chance(percent);
    value.ended         = chance(percent);
    value.drop_unlinked = chance(percent);
    value.drop_table    = chance(percent);
    value.late          = chance(percent);
    value.drop_late     = chance(percent);
    value.acct_lost     = chance(percent / 2);
    value.batch_done    = chance(percent);
    return value;
  endfunction

  function automatic stat_evt_t every_event();
    stat_evt_t value;
    value           = '1;
    value.peaks     = 2'd3;
    value.drop_fifo = 2'd3;
    return value;
  endfunction

  // Linking figures, mostly plausible, sometimes anywhere up to the top
  function automatic link_perf_t random_perf();
    link_perf_t value;
    value.cycles = 32'($urandom_range(1000, 400000));
    value.search = 32'($urandom_range(0, 300000));
    value.coast  = 32'($urandom_range(0, 9000));
    value.update = 32'($urandom_range(0, 40000));
    value.tracks = COUNT_W'($urandom);
    if (chance(10)) begin
      value.cycles = $urandom;
      value.search = $urandom;
      value.coast  = $urandom;
      value.update = $urandom;
    end
    if (chance(5)) value.cycles = COUNT_TOP;
    return value;
  endfunction

  // Drive the bus and the event inputs one cycle ahead
  always @(posedge clk) begin : driver
    bit aw_handshake;
    bit w_handshake;
    bit ar_handshake;
    bit write_completes;
    int unsigned paired_before;
    int unsigned paired_after;
    bit offer;
    // A beat taken at a reset edge is lost
    aw_handshake = awvalid && awready && rst_n;
    w_handshake = wvalid && wready && rst_n;
    ar_handshake = arvalid && arready && rst_n;
    paired_before = (aw_accepted < w_accepted) ? aw_accepted : w_accepted;
    paired_after = (aw_accepted + int'(aw_handshake) < w_accepted + int'(w_handshake)) ?
        aw_accepted + int'(aw_handshake) : w_accepted + int'(w_handshake);
    write_completes = paired_after > paired_before;

    // Retire accepted beats and answered transfers
    if (aw_handshake) begin
      void'(aw_queue.pop_front());
      aw_accepted++;
    end
    if (w_handshake) begin
      void'(w_queue.pop_front());
      w_accepted++;
    end
    if (ar_handshake) void'(ar_queue.pop_front());
    if (bvalid && bready && rst_n && writes_open > 0) writes_open--;
    if (rvalid && rready && rst_n && reads_open > 0) reads_open--;

    if (reset_cycles_left > 0) begin
      reset_cycles_left--;
      rst_n <= 1'b0;

      // Sometimes offer the waiting requests in the first cycle of reset, where they may be lost
      offer = rst_n && (reset_offer || chance(50));
      reset_offer = 1'b0;
      awvalid <= offer && aw_queue.size() > 0;
      wvalid  <= offer && w_queue.size() > 0;
      arvalid <= offer && ar_queue.size() > 0;
      if (aw_queue.size() > 0) awaddr <= aw_queue[0].addr;
      if (w_queue.size() > 0) begin
        wdata <= w_queue[0].data;
        wstrb <= w_queue[0].strb;
      end
      if (ar_queue.size() > 0) araddr <= ar_queue[0].addr;
      bready <= 1'b0;
      rready <= 1'b0;
      stat <= '0;
      link_perf_valid <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      event_queue.delete();
      writes_open = 0;
      reads_open  = 0;
      aw_accepted = 0;
      w_accepted  = 0;
      hold_mode   = HOLD_NONE;
    end else begin
      rst_n <= 1'b1;

      // Offer the next beats
      if (!awvalid || aw_handshake || !rst_n) begin
        if (aw_queue.size() > 0 && (aw_queue[0].immediate || chance(valid_rate))) begin
          awvalid <= 1'b1;
          awaddr  <= aw_queue[0].addr;
          awprot  <= 3'($urandom);
        end else begin
          awvalid <= 1'b0;
          awaddr  <= 8'($urandom);
        end
      end
      if (!wvalid || w_handshake || !rst_n) begin
        if (w_queue.size() > 0 && (w_queue[0].immediate || chance(valid_rate))) begin
          wvalid <= 1'b1;
          wdata  <= w_queue[0].data;
          wstrb  <= w_queue[0].strb;
        end else begin
          wvalid <= 1'b0;
          wdata  <= $urandom;
          wstrb  <= 4'($urandom);
        end
      end
      if (!arvalid || ar_handshake || !rst_n) begin
        if (ar_queue.size() > 0 && (ar_queue[0].immediate || chance(valid_rate))) begin
          arvalid <= 1'b1;
          araddr  <= ar_queue[0].addr;
          arprot  <= 3'($urandom);
        end else begin
          arvalid <= 1'b0;
          araddr  <= 8'($urandom);
        end
      end
      bready <= chance(ready_rate);
      rready <= chance(ready_rate);

      // Hold a directed event until its write completes or its read is accepted
      if (hold_mode == HOLD_TO_WRITE && write_completes) hold_mode = HOLD_NONE;
      if (hold_mode == HOLD_TO_READ && ar_handshake) hold_mode = HOLD_NONE;
      if (hold_mode != HOLD_NONE) begin
        stat <= held_stat;
        link_perf_valid <= held_perf_valid;
        link_perf <= held_perf;
      end else if (event_queue.size() > 0) begin
        stat <= event_queue.pop_front();
        link_perf_valid <= 1'b0;
      end else begin
        stat <= events_on ? random_events(event_rate) : '0;
        link_perf_valid <= perf_on && chance(perf_rate);
        link_perf <= random_perf();
      end
      if (chance(10)) live_tracks <= COUNT_W'($urandom);
    end
  end

  // Reference model and checks, on the values of the cycle that ends at this edge
  expected_read_t               read_expected             [$];
  logic           [        1:0] write_expected            [$];
  logic           [        7:0] aw_seen                   [$];
  logic           [       35:0] w_seen                    [$];
  bit                           reset_before = 1'b0;
  bit                           response_due = 1'b0;
  logic           [COUNT_W-1:0] live_before = '0;
  bit                           deposit_due = 1'b0;
  logic           [       31:0] deposit_value = '0;
  bit                           second_after_reset = 1'b0;
  bit                           write_idle_before = 1'b0;
  bit                           read_idle_before = 1'b0;

  always @(posedge clk) begin : monitor
    bit                    write_done;
    logic           [ 7:0] write_offset;
    logic           [31:0] write_data;
    logic           [ 3:0] write_strb;
    logic           [31:0] mask;
    logic           [ 7:0] read_offset;
    logic           [ 4:0] status_clear;
    logic           [ 4:0] events;
    logic           [32:0] sum;
    bit                    clear;
    bit                    irq_before;
    bit                    write_idle;
    bit                    read_idle;
    expected_read_t        expected;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("apv_regs_tb: ERROR cycle watchdog of %0d cycles expired", WATCHDOG_CYCLES);
      $display("FAIL apv_regs_tb: watchdog");
      $finish;
    end

    if (!rst_n) begin
      // Nothing is offered or accepted once the reset edge has passed
      if (reset_before) begin
        check(!awready && !wready && !arready && !bvalid && !rvalid,
              "a ready or valid is high in reset");
      end else begin
        if ((awvalid && awready) || (wvalid && wready)) cover_hits[COVER_WRITE_AT_RESET_EDGE]++;
        if (arvalid && arready) cover_hits[COVER_READ_AT_RESET_EDGE]++;
      end
      if (ref_known && (read_expected.size() > 0 || write_expected.size() > 0 ||
                        aw_seen.size() > 0 || w_seen.size() > 0)) begin
        cover_hits[COVER_RESET_IN_FLIGHT]++;
      end
      if (aw_seen.size() > 0 || w_seen.size() > 0) cover_hits[COVER_RESET_BETWEEN_BEATS]++;
      read_expected.delete();
      write_expected.delete();
      aw_seen.delete();
      w_seen.delete();
      response_due = 1'b0;
      reference_reset();
      reset_before = 1'b1;
      second_after_reset = 1'b0;
      write_idle_before = 1'b0;
      read_idle_before = 1'b0;
      live_before = live_tracks;
    end else if (ref_known) begin
      // Readies stay low in the first cycle after reset and are high from the second
      if (reset_before) begin
        check(!awready && !wready && !arready && !bvalid && !rvalid,
              "a ready or valid is high in the first cycle after reset");
        if (awvalid && wvalid && arvalid) cover_hits[COVER_FIRST_CYCLE_ACCESS]++;
      end else if (second_after_reset) begin
        check(awready && wready && arready, "a ready is low in the second cycle after reset");
      end
      second_after_reset = reset_before;

      // One write and one read at a time
      write_idle = !bvalid && aw_seen.size() == 0 && w_seen.size() == 0 && !response_due;
      read_idle = !rvalid && read_expected.size() == 0;
      if (!reset_before) begin
        if (bvalid && !bready) begin
          check(!awready && !wready, "a write beat is ready while BVALID waits");
          if (awvalid || wvalid) cover_hits[COVER_WRITE_BEHIND_RESPONSE]++;
        end
        if (rvalid && !rready) begin
          check(!arready, "ARREADY is high while RVALID waits");
          if (arvalid) cover_hits[COVER_READ_BEHIND_RESPONSE]++;
        end
        if (aw_seen.size() > 0) begin
          check(!awready, "AWREADY is high while an accepted address waits for its data");
          if (awvalid) cover_hits[COVER_ADDRESS_WAITS]++;
        end
        if (w_seen.size() > 0) begin
          check(!wready, "WREADY is high while an accepted data beat waits for its address");
          if (wvalid) cover_hits[COVER_DATA_WAITS]++;
        end
        check(!bvalid || write_expected.size() > 0, "BVALID is high with no write open");
        check(!rvalid || read_expected.size() > 0, "RVALID is high with no read open");

        // A channel that has been idle for a whole cycle is ready
        if (write_idle && write_idle_before) begin
          check(awready && wready, "a write ready is low on an idle bus");
        end
        if (read_idle && read_idle_before) check(arready, "ARREADY is low on an idle bus");
      end
      write_idle_before = write_idle;
      read_idle_before  = read_idle;

      // Outputs driven from the registers of this cycle
      check(irq == |(ref_status & ref_enable), $sformatf(
            "o_irq is %0b with status %05b and enable %05b", irq, ref_status, ref_enable));
      check(cfg_next == reference_cfg(), $sformatf(
            "o_cfg_next %h differs from the shadow registers %h", cfg_next, reference_cfg()));

      // Responses
      if (response_due) begin
        check(bvalid, "BVALID did not rise in the cycle after the write took effect");
        response_due = 1'b0;
      end
      if (bvalid && bready) begin
        if (write_expected.size() == 0) begin
          check(1'b0, "write response without a write");
        end else begin
          check(bresp == write_expected[0], $sformatf(
                "write answered %0d, expected %0d", bresp, write_expected[0]));
          void'(write_expected.pop_front());
        end
      end
      if (bvalid && !bready) cover_hits[COVER_RESPONSE_HELD]++;
      if (rvalid && rready) begin
        if (read_expected.size() == 0) begin
          check(1'b0, "read response without a read");
        end else begin
          expected = read_expected.pop_front();
          check(rresp == expected.resp, $sformatf(
                "read of %s answered %0d, expected %0d",
                register_name(
                    expected.offset
                ),
                rresp,
                expected.resp
                ));
          check(rdata == expected.data || rdata == expected.other, $sformatf(
                "read of %s returned %08h, expected %08h",
                register_name(
                    expected.offset
                ),
                rdata,
                expected.data
                ));
        end
      end

      // Requests accepted in this cycle
      events = event_status(stat);
      write_done = 1'b0;
      if (awvalid && awready) aw_seen.push_back(awaddr & 8'hFC);
      if (wvalid && wready) w_seen.push_back({wstrb, wdata});
      if (aw_seen.size() > 0 && w_seen.size() > 0) begin
        if (!(awvalid && awready && wvalid && wready)) cover_hits[COVER_SPLIT_WRITE]++;
        write_done = 1'b1;
        write_offset = aw_seen.pop_front();
        {write_strb, write_data} = w_seen.pop_front();
        write_expected.push_back(is_mapped(write_offset) ? RESP_OKAY : RESP_SLVERR);
        if (!is_mapped(write_offset)) cover_hits[COVER_WRITE_SLVERR]++;
        if (write_expected.size() == 1) response_due = 1'b1;
      end
      if (arvalid && arready) begin
        read_offset     = araddr & 8'hFC;
        expected.offset = read_offset;
        expected.data   = reference_read(read_offset, live_tracks);

        // STAT_TRACKS follows an input, so the live count of the previous cycle is accepted too
        expected.other  = reference_read(read_offset, live_before);
        expected.resp   = is_mapped(read_offset) ? RESP_OKAY : RESP_SLVERR;
        read_expected.push_back(expected);
        if (!is_mapped(read_offset)) cover_hits[COVER_READ_SLVERR]++;
        if (write_done && write_offset == read_offset) cover_hits[COVER_READ_WITH_WRITE]++;
        if (counter_index(
                read_offset
            ) >= 0 && event_steps(
                stat, counter_index(read_offset)
            ) > 0) begin
          cover_hits[COVER_COUNTER_READ_WITH_EVENT]++;
        end
        if (figure_index(read_offset) >= 0 && link_perf_valid) begin
          cover_hits[COVER_FIGURE_READ_WITH_LINKING]++;
        end
      end

      // Configuration, enable and status
      mask = strobe_mask(write_strb);
      status_clear = '0;
      clear = 1'b0;
      if (write_done && is_config(write_offset)) begin
        ref_config[write_offset] =
            correct(write_offset, (ref_config[write_offset] & ~mask) | (write_data & mask));
      end
      if (write_done && write_offset == ADDR_IRQ_ENABLE) begin
        irq_before = |(ref_status & ref_enable);
        ref_enable = (ref_enable & ~mask[4:0]) | (write_data[4:0] & mask[4:0]);
        if (!irq_before && |(ref_status & ref_enable)) cover_hits[COVER_IRQ_BY_ENABLE]++;
      end
      if (write_done && write_offset == ADDR_IRQ_STATUS) status_clear = write_data[4:0] & mask[4:0];
      if (write_done && write_offset == ADDR_STAT_CLEAR) clear = write_strb[0] && write_data[0];
      // A status event sets its bit even in the cycle of a status clear or a STAT_CLEAR
      if (|(status_clear & events)) cover_hits[COVER_STATUS_CLEAR_WITH_EVENT]++;
      if (|(ref_status & ref_enable) && !(|(((ref_status & ~status_clear) | events) & ref_enable))) begin
        cover_hits[COVER_IRQ_DROPPED_BY_CLEAR]++;
      end
      ref_status = (ref_status & ~status_clear) | events;

      // Counters saturate, and an event in the cycle of a clear is lost
      for (int i = 0; i < COUNTERS; i++) begin
        if (clear) begin
          if (event_steps(stat, i) > 0) cover_hits[COVER_CLEAR_WITH_EVENT]++;
          ref_count[i] = '0;
        end else begin
          sum = {1'b0, ref_count[i]} + 33'(event_steps(stat, i));
          if (ref_count[i] == COUNT_TOP && event_steps(stat, i) > 0) begin
            cover_hits[COVER_COUNTER_HELD_AT_TOP]++;
          end
          if (ref_count[i] != COUNT_TOP && sum > 33'(COUNT_TOP)) begin
            cover_hits[COVER_COUNTER_STEPS_OVER_TOP]++;
          end
          ref_count[i] = (sum > 33'(COUNT_TOP)) ? COUNT_TOP : sum[31:0];
        end
      end

      // A linking that finishes in the cycle of a clear is lost like a counter event
      if (clear) begin
        if (link_perf_valid) cover_hits[COVER_CLEAR_WITH_LINKING]++;
        foreach (ref_figure[i]) ref_figure[i] = '0;
      end else if (link_perf_valid) begin
        if (link_perf.cycles == COUNT_TOP) cover_hits[COVER_FIGURES_AT_TOP]++;
        if (ref_figure[5] > link_perf.cycles) cover_hits[COVER_MAXIMUM_KEPT]++;
        ref_figure[0] = link_perf.cycles;
        ref_figure[1] = link_perf.search;
        ref_figure[2] = link_perf.coast;
        ref_figure[3] = link_perf.update;
        ref_figure[4] = 32'(link_perf.tracks);
        if (link_perf.cycles > ref_figure[5]) ref_figure[5] = link_perf.cycles;
      end

      // Counter value deposited at this edge
      if (deposit_due) begin
        foreach (ref_count[i]) ref_count[i] = deposit_value;
        deposit_due = 1'b0;
      end
      reset_before = 1'b0;
      live_before  = live_tracks;
    end
  end

  // Response channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else begin
    errors++;
    $display("apv_regs_tb: ERROR at cycle %0d: BVALID or BRESP changed before BREADY", cycle);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else begin
    errors++;
    $display("apv_regs_tb: ERROR at cycle %0d: RVALID, RDATA or RRESP changed before RREADY",
             cycle);
  end

  // Bus requests, placed on the negative edge so the driver sees them at the next edge
  task automatic queue_address(logic [7:0] addr, bit immediate = 1'b0);
    write_t request;
    request.addr = addr;
    request.data = '0;
    request.strb = '0;
    request.immediate = immediate;
    aw_queue.push_back(request);
  endtask

  task automatic queue_data(logic [31:0] data, logic [3:0] strb, bit immediate = 1'b0);
    write_t request;
    request.addr = '0;
    request.data = data;
    request.strb = strb;
    request.immediate = immediate;
    w_queue.push_back(request);
  endtask

  task automatic queue_write(logic [7:0] addr, logic [31:0] data, logic [3:0] strb,
                             bit immediate = 1'b0);
    queue_address(addr, immediate);
    queue_data(data, strb, immediate);
    writes_open++;
  endtask

  task automatic queue_read(logic [7:0] addr, bit immediate = 1'b0);
    read_t request;
    request.addr = addr;
    request.immediate = immediate;
    ar_queue.push_back(request);
    reads_open++;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    @(negedge clk);
    while (aw_queue.size() > 0 || w_queue.size() > 0 || ar_queue.size() > 0 || writes_open > 0 ||
           reads_open > 0 || reset_cycles_left > 0 || hold_mode != HOLD_NONE ||
           event_queue.size() > 0) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) begin
        $display("apv_regs_tb: ERROR bus did not go idle in 20000 cycles");
        $display("FAIL apv_regs_tb: bus hang");
        $finish;
      end
    end
  endtask

  task automatic write_reg(logic [7:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    @(negedge clk);
    queue_write(addr, data, strb);
  endtask

  task automatic read_reg(logic [7:0] addr);
    @(negedge clk);
    queue_read(addr);
  endtask

  task automatic read_all();
    wait_idle();
    for (int offset = 0; offset < 256; offset += 4) read_reg(8'(offset) | 8'($urandom_range(0, 3)));
    wait_idle();
  endtask

  task automatic read_counters();
    wait_idle();
    for (int i = 0; i < COUNTERS; i++) read_reg(COUNTER_ADDR[i]);
    for (int offset = ADDR_LINK_CYCLES; offset <= ADDR_LINK_MAX; offset += 4) read_reg(8'(offset));
    read_reg(ADDR_IRQ_STATUS);
    wait_idle();
  endtask

  // Drive events for one cycle each, on an idle bus
  task automatic pulse_events(stat_evt_t value, int unsigned cycles = 1);
    wait_idle();
    @(negedge clk);
    repeat (cycles) event_queue.push_back(value);
    wait_idle();
  endtask

  // Set status bits through their events
  task automatic raise_status(logic [4:0] bits);
    stat_evt_t value;
    value             = '0;
    value.batch_done  = bits[0];
    value.drop_fifo   = bits[1] ? 2'd1 : 2'd0;
    value.late        = bits[2];
    value.input_error = bits[3];
    value.acct_lost   = bits[4];
    pulse_events(value);
  endtask

  // Hold events from the next cycle until the write completes
  task automatic write_with_events(logic [7:0] addr, logic [31:0] data, logic [3:0] strb,
                                   stat_evt_t value, bit perf_valid = 1'b0);
    wait_idle();
    @(negedge clk);
    held_stat = value;
    held_perf_valid = perf_valid;
    held_perf = random_perf();
    hold_mode = HOLD_TO_WRITE;
    queue_write(addr, data, strb, 1'b1);
    wait_idle();
  endtask

  // Hold events from the next cycle until the read is accepted
  task automatic read_with_events(logic [7:0] addr, stat_evt_t value, bit perf_valid = 1'b0);
    wait_idle();
    @(negedge clk);
    held_stat = value;
    held_perf_valid = perf_valid;
    held_perf = random_perf();
    hold_mode = HOLD_TO_READ;
    queue_read(addr, 1'b1);
    wait_idle();
  endtask

  task automatic apply_reset(int unsigned cycles, bit probe);
    @(negedge clk);
    reset_cycles_left = cycles;
    probe_armed = probe;
    @(negedge clk);
    while (reset_cycles_left > 0) @(negedge clk);

    // Offer a write and a read in the first cycle after reset, to be taken in the second
    if (probe_armed) begin
      queue_write(ADDR_GEOM1, $urandom, 4'hF, 1'b1);
      queue_read(ADDR_GEOM1, 1'b1);
      probe_armed = 1'b0;
    end
  endtask

  // The counters are read-only and need 2^32 events to fill, and the ports offer no other way
  // to preset them, so the value is deposited into the counter flops by name
  task automatic deposit_counters(logic [31:0] value);
    bit events_were_on = events_on;
    bit perf_was_on = perf_on;
    events_on = 1'b0;
    perf_on   = 1'b0;
    wait_idle();
    repeat (2) @(negedge clk);
    force u_dut.count_r = {COUNTERS{value}};
    deposit_value = value;
    deposit_due   = 1'b1;
    @(negedge clk);
    release u_dut.count_r;
    events_on = events_were_on;
    perf_on   = perf_was_on;
  endtask

  task automatic random_traffic(int unsigned operations);
    logic [7:0] addr;
    for (int unsigned i = 0; i < operations; i++) begin
      @(negedge clk);
      while (writes_open + reads_open > 6) @(negedge clk);
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4, 5: begin
          addr = 8'($urandom_range(1, 7) * 4);
          queue_write(addr | 8'($urandom_range(0, 3)), $urandom, chance(80) ? 4'hF : 4'($urandom));
        end
        6: queue_write(ADDR_IRQ_STATUS, 32'($urandom), chance(80) ? 4'hF : 4'($urandom));
        7: queue_write(ADDR_IRQ_ENABLE, 32'($urandom), chance(80) ? 4'hF : 4'($urandom));
        8: begin
          if (chance(25)) queue_write(ADDR_STAT_CLEAR, $urandom, 4'($urandom));
          else queue_write(8'($urandom) & 8'hFC, $urandom, 4'($urandom));
        end
        9, 10, 11, 12, 13, 14, 15: queue_read(COUNTER_ADDR[$urandom_range(0, COUNTERS-1)]);
        16: queue_read(8'($urandom_range(ADDR_STAT_TRACKS, ADDR_STAT_ACCT_LOST)) & 8'hFC);
        17: queue_read(chance(50) ? ADDR_IRQ_STATUS : ADDR_IRQ_ENABLE);
        default: queue_read(8'($urandom));
      endcase
    end
    wait_idle();
  endtask

  task automatic reset_during_traffic(int unsigned pulses);
    for (int unsigned i = 0; i < pulses; i++) begin
      repeat ($urandom_range(300, 3000)) @(negedge clk);
      apply_reset($urandom_range(1, 3), chance(50));
    end
  endtask

  initial begin
    int unsigned seed;
    stat_evt_t value;
    link_perf_t perf;
    logic [4:0] status;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("profile=%s", profile)) profile = "steady_host";
    void'($urandom(seed));
    set_profile(profile);
    foreach (cover_hits[i]) cover_hits[i] = 0;
    $display("apv_regs_tb: profile %s, seed %0d", profile, seed);

    // Leave the reset of time zero, then access in the first cycle after it
    while (reset_cycles_left > 0) @(negedge clk);
    queue_write(ADDR_GEOM1, $urandom, 4'hF, 1'b1);
    queue_read(ADDR_GEOM1, 1'b1);
    wait_idle();

    $display("apv_regs_tb: reset values and the whole address space");
    read_all();

    $display("apv_regs_tb: geometry corrections");
    for (int i = 0; i < 2048; i++) begin
      write_reg(ADDR_GEOM0 | 8'($urandom_range(0, 3)), {
                5'($urandom), 11'((i * 613) % 2048), 5'($urandom), 11'(i)}, 4'hF);
      if (i % 4 == 0) read_reg(ADDR_GEOM0);
      if (i % 64 == 0) wait_idle();
    end
    read_all();

    $display("apv_regs_tb: radius and candidate corrections");
    for (int code = 0; code < 128; code++) begin
      write_reg(ADDR_LINK0, {
                9'($urandom),
                7'(code),
                1'($urandom),
                7'((code + 37) % 128),
                1'($urandom),
                7'((code + 91) % 128)
                }, 4'hF);
      read_reg(ADDR_LINK0);
    end
    for (int code = 0; code < 32; code++) begin
      write_reg(ADDR_LINK1, {22'($urandom), 2'(code >> 3), 5'($urandom), 3'(code)}, 4'hF);
      read_reg(ADDR_LINK1);
    end
    for (int i = 0; i < 64; i++) begin
      write_reg(8'($urandom_range(1, 7) * 4), $urandom, 4'($urandom));
      read_reg(8'($urandom_range(1, 7) * 4));
    end
    read_all();

    $display("apv_regs_tb: second address or data beat before the first write completes");
    for (int order = 0; order < 2; order++) begin
      wait_idle();
      @(negedge clk);
      writes_open += 2;
      if (order == 0) begin
        queue_address(ADDR_GEOM1, 1'b1);
        queue_address(ADDR_CTRL, 1'b1);
      end else begin
        queue_data(32'h2AA, 4'hF, 1'b1);
        queue_data(32'h1, 4'hF, 1'b1);
      end
      repeat (6) @(negedge clk);
      if (order == 0) begin
        queue_data(32'h155, 4'hF, 1'b1);
        queue_data(32'h1, 4'hF, 1'b1);
      end else begin
        queue_address(ADDR_GEOM1, 1'b1);
        queue_address(ADDR_CTRL, 1'b1);
      end
      read_all();
    end

    $display("apv_regs_tb: writes to read-only registers");
    read_with_events(ADDR_LINK_CYCLES, every_event(), 1'b1);
    for (int offset = 8'h40; offset <= ADDR_STAT_ACCT_LOST; offset += 4) begin
      write_reg(8'(offset), 32'hFFFF_FFFF);
    end
    write_reg(ADDR_ID, 32'h0);
    read_all();

    $display("apv_regs_tb: random traffic with events and resets");
    events_on = 1'b1;
    perf_on   = 1'b1;
    write_reg(ADDR_IRQ_ENABLE, 32'h1F);
    fork
      random_traffic(RANDOM_OPS);
      reset_during_traffic(3);
    join
    read_all();

    $display("apv_regs_tb: events in the cycle of a clearing write");
    events_on = 1'b0;
    perf_on   = 1'b0;
    wait_idle();
    repeat (4) @(negedge clk);
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      write_reg(ADDR_IRQ_ENABLE, 32'($urandom_range(0, 31)));
      value = '0;
      case (bit_index)
        0: value.batch_done = 1'b1;
        1: value.drop_fifo = 2'($urandom_range(1, 3));
        2: value.late = 1'b1;
        3: value.input_error = 1'b1;
        default: value.acct_lost = 1'b1;
      endcase
      write_with_events(ADDR_IRQ_STATUS, 32'h1F, 4'h1, value);
      read_reg(ADDR_IRQ_STATUS);
      write_with_events(ADDR_STAT_CLEAR, 32'h1, 4'h1, value, 1'b1);
      read_counters();
    end
    for (int i = 0; i < 5; i++) begin
      value = '0;
      case (i)
        0: value.drop_cap = 1'b1;
        1: value.drop_unlinked = 1'b1;
        2: value.drop_table = 1'b1;
        3: value.drop_late = 1'b1;
        default: value = every_event();
      endcase
      write_with_events(ADDR_IRQ_STATUS, 32'h2, 4'hF, value);
      read_reg(ADDR_IRQ_STATUS);
    end
    write_with_events(ADDR_STAT_CLEAR, 32'h1, 4'hF, every_event(), 1'b1);
    read_counters();

    $display("apv_regs_tb: each event alone");
    for (int field = 0; field < 13; field++) begin
      write_reg(ADDR_IRQ_STATUS, 32'h1F);
      value = '0;
      case (field)
        0: value.frame = 1'b1;
        1: value.peaks = 2'($urandom_range(1, 3));
        2: value.born = 1'b1;
        3: value.ended = 1'b1;
        4: value.drop_fifo = 2'($urandom_range(1, 3));
        5: value.drop_cap = 1'b1;
        6: value.drop_unlinked = 1'b1;
        7: value.drop_table = 1'b1;
        8: value.late = 1'b1;
        9: value.input_error = 1'b1;
        10: value.drop_late = 1'b1;
        11: value.acct_lost = 1'b1;
        default: value.batch_done = 1'b1;
      endcase
      pulse_events(value);
      read_counters();
    end

    $display("apv_regs_tb: status clears by byte strobe");
    raise_status(5'h1F);
    write_reg(ADDR_IRQ_STATUS, 32'h15, 4'h1);
    read_reg(ADDR_IRQ_STATUS);
    raise_status(5'h1F);
    write_reg(ADDR_IRQ_STATUS, 32'hFFFF_FF1F, 4'hE);
    read_reg(ADDR_IRQ_STATUS);
    write_reg(ADDR_IRQ_STATUS, 32'h1F, 4'h0);
    read_reg(ADDR_IRQ_STATUS);

    $display("apv_regs_tb: STAT_CLEAR writes that clear nothing");
    pulse_events(every_event(), 3);
    write_reg(ADDR_STAT_CLEAR, 32'h0);
    write_reg(ADDR_STAT_CLEAR, 32'hFFFF_FFFF, 4'hE);
    write_reg(ADDR_STAT_CLEAR, 32'hFFFF_FFFE);
    read_counters();
    write_reg(ADDR_STAT_CLEAR, 32'h1, 4'h1);
    read_counters();

    $display("apv_regs_tb: every interrupt enable against each status");
    for (int pattern = 0; pattern < 7; pattern++) begin
      status = (pattern < 5) ? 5'(1 << pattern) : (pattern == 5) ? 5'h1F : 5'h0;
      write_reg(ADDR_IRQ_STATUS, 32'h1F);
      if (status != 5'h0) raise_status(status);
      for (int enable = 0; enable < 32; enable++) write_reg(ADDR_IRQ_ENABLE, 32'(enable));
      read_reg(ADDR_IRQ_STATUS);
      wait_idle();
    end

    $display("apv_regs_tb: reads in the cycle of their own event");
    for (int i = 0; i < COUNTERS; i++) begin
      read_with_events(COUNTER_ADDR[i], every_event());
      read_with_events(COUNTER_ADDR[i], random_events(50));
    end
    for (int offset = ADDR_LINK_CYCLES; offset <= ADDR_LINK_MAX; offset += 4) begin
      read_with_events(8'(offset), '0, 1'b1);
    end
    read_with_events(ADDR_IRQ_STATUS, every_event());
    read_counters();

    $display("apv_regs_tb: saturation at the top");
    deposit_counters(32'hFFFF_FFF0);
    events_on = 1'b1;
    for (int i = 0; i < 30; i++) begin
      read_reg(COUNTER_ADDR[$urandom_range(0, COUNTERS-1)]);
      repeat (2) @(negedge clk);
    end
    read_counters();
    events_on = 1'b0;
    deposit_counters(32'hFFFF_FFFE);
    write_with_events(ADDR_IRQ_ENABLE, 32'h1F, 4'hF, every_event());
    read_counters();
    for (int i = 0; i < COUNTERS; i++) read_with_events(COUNTER_ADDR[i], every_event());
    read_counters();
    deposit_counters(COUNT_TOP);
    write_with_events(ADDR_STAT_CLEAR, 32'h1, 4'h1, every_event());
    read_counters();

    $display("apv_regs_tb: linking figures at the top");
    perf.cycles = COUNT_TOP;
    perf.search = COUNT_TOP;
    perf.coast  = COUNT_TOP;
    perf.update = COUNT_TOP;
    perf.tracks = '1;
    @(negedge clk);
    held_stat = '0;
    held_perf_valid = 1'b1;
    held_perf = perf;
    hold_mode = HOLD_TO_READ;
    queue_read(ADDR_LINK_MAX, 1'b1);
    wait_idle();
    read_counters();
    for (int i = 0; i < 8; i++) begin
      read_with_events(8'(ADDR_LINK_CYCLES + 4 * $urandom_range(0, 5)), '0, 1'b1);
    end
    read_counters();
    write_with_events(ADDR_STAT_CLEAR, 32'h1, 4'h1, '0, 1'b1);
    read_counters();

    $display("apv_regs_tb: reset with transfers in flight");
    events_on = 1'b1;
    perf_on   = 1'b1;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      queue_write(8'($urandom_range(1, 10) * 4), $urandom, 4'hF, 1'b1);
      queue_read(8'($urandom_range(0, 34) * 4), 1'b1);
      queue_write(ADDR_LINK1, $urandom, 4'hF, 1'b1);
      queue_read(ADDR_LINK1, 1'b1);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      apply_reset($urandom_range(1, 2), 1'b1);
      wait_idle();
      read_all();
    end

    $display("apv_regs_tb: reset between the beats of a write");
    for (int order = 0; order < 2; order++) begin
      wait_idle();
      @(negedge clk);
      if (order == 0) queue_address(ADDR_GEOM1, 1'b1);
      else queue_data(32'h2AA, 4'hF, 1'b1);
      while (aw_queue.size() > 0 || w_queue.size() > 0) @(negedge clk);
      apply_reset($urandom_range(1, 2), 1'b0);

      // The beat left over from before the reset must not complete a write
      if (order == 0) queue_data(32'h3FF, 4'hF, 1'b1);
      else queue_address(ADDR_CTRL, 1'b1);
      repeat (6) begin
        @(negedge clk);
        check(!bvalid, "a write completed from a single beat after reset");
      end
      writes_open++;
      if (order == 0) queue_address(ADDR_GEOM1, 1'b1);
      else queue_data(32'h1, 4'hF, 1'b1);
      read_all();
    end

    // Offer a write and a read in the first cycle of reset, taken at its edge and never answered
    @(negedge clk);
    queue_write(ADDR_GEOM1, $urandom, 4'hF, 1'b1);
    queue_read(ADDR_ID, 1'b1);
    reset_offer = 1'b1;
    reset_cycles_left = 2;
    wait_idle();
    repeat (4) begin
      @(negedge clk);
      check(!bvalid && !rvalid, "a request taken at the first edge of reset was answered");
    end
    read_all();

    $display("apv_regs_tb: final read of every register");
    events_on = 1'b0;
    perf_on   = 1'b0;
    wait_idle();
    repeat (4) @(negedge clk);
    read_all();
    repeat (8) @(negedge clk);
    check(read_expected.size() == 0 && write_expected.size() == 0, "responses still outstanding");
    check(!bvalid && !rvalid, "a response is offered with no transfer open");

    for (int i = 0; i < COVERS; i++) begin
      $display("apv_regs_tb: %-46s %0d", COVER_NAME[i], cover_hits[i]);
      check(cover_hits[i] > 0, $sformatf("scenario not reached: %s", COVER_NAME[i]));
    end
    $display("apv_regs_tb: %0d checks in %0d cycles", checks, cycle);
    if (errors == 0) $display("PASS apv_regs_tb");
    else $display("FAIL apv_regs_tb: %0d errors", errors);
    $finish;
  end

endmodule
