// Register block

module apv_regs
  import apv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1280,
    parameter int unsigned MAX_HEIGHT = 1024
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_axil_awvalid,
    output logic                         o_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits 1:0 and the protection type are ignored
    input  logic       [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic       [            2:0] i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_axil_wvalid,
    output logic                         o_axil_wready,
    input  logic       [           31:0] i_axil_wdata,
    input  logic       [            3:0] i_axil_wstrb,
    output logic                         o_axil_bvalid,
    input  logic                         i_axil_bready,
    output logic       [            1:0] o_axil_bresp,
    input  logic                         i_axil_arvalid,
    output logic                         o_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // address bits 1:0 and the protection type are ignored
    input  logic       [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic       [            2:0] i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_axil_rvalid,
    input  logic                         i_axil_rready,
    output logic       [           31:0] o_axil_rdata,
    output logic       [            1:0] o_axil_rresp,
    output cfg_t                         o_cfg_next,
    input  stat_evt_t                    i_stat,
    input  logic       [    COUNT_W-1:0] i_live_tracks,
    input  logic                         i_link_perf_valid,
    input  link_perf_t                   i_link_perf,
    output logic                         o_irq
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned COUNTERS = 12;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 8'h00;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_CTRL = 8'h04;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GEOM0 = 8'h08;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_GEOM1 = 8'h0C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_DETECT0 = 8'h10;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_DETECT1 = 8'h14;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK0 = 8'h18;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK1 = 8'h1C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 8'h20;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_ENABLE = 8'h24;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_CLEAR = 8'h28;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_FRAMES = 8'h40;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_PEAKS = 8'h44;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_TRACKS = 8'h48;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_BORN = 8'h4C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_ENDED = 8'h50;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_DROP_FIFO = 8'h54;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_DROP_CAP = 8'h58;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_DROP_LINK = 8'h5C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_DROP_TABLE = 8'h60;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_LATE = 8'h64;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_INPUT_ERR = 8'h68;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_DROP_LATE = 8'h6C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_CYCLES = 8'h70;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_SEARCH = 8'h74;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_COAST = 8'h78;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_UPDATE = 8'h7C;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_TRACKS = 8'h80;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_MAX = 8'h84;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_ACCT_LOST = 8'h88;

  // Counter indices
  localparam int unsigned CNT_FRAMES = 0;
  localparam int unsigned CNT_PEAKS = 1;
  localparam int unsigned CNT_BORN = 2;
  localparam int unsigned CNT_ENDED = 3;
  localparam int unsigned CNT_DROP_FIFO = 4;
  localparam int unsigned CNT_DROP_CAP = 5;
  localparam int unsigned CNT_DROP_LINK = 6;
  localparam int unsigned CNT_DROP_TABLE = 7;
  localparam int unsigned CNT_LATE = 8;
  localparam int unsigned CNT_INPUT_ERR = 9;
  localparam int unsigned CNT_DROP_LATE = 10;
  localparam int unsigned CNT_ACCT_LOST = 11;

  // Interrupt bits
  localparam int unsigned IRQ_BATCH = 0;
  localparam int unsigned IRQ_DROP = 1;
  localparam int unsigned IRQ_LATE = 2;
  localparam int unsigned IRQ_INPUT = 3;
  localparam int unsigned IRQ_ACCT_LOST = 4;

  // Reset values
  localparam int unsigned RESET_WIDTH = (MAX_WIDTH < 1280) ? MAX_WIDTH : 1280;
  localparam int unsigned RESET_HEIGHT = (MAX_HEIGHT < 1024) ? MAX_HEIGHT : 1024;
  localparam int unsigned MIN_WIDTH = 64;
  localparam int unsigned MIN_HEIGHT = 16;
  localparam fp_t RESET_CENSOR = 7'h0C;
  localparam fp_t RESET_EDGE = 7'h10;
  localparam fp_t RESET_K = 7'h14;
  localparam fp_t RESET_R1 = 7'h14;
  localparam fp_t RESET_R2 = 7'h0A;
  localparam fp_t RESET_RB = 7'h22;
  localparam fp_t RADIUS_MAX = 7'h17;
  localparam fp_t BIRTH_RADIUS_MAX = 7'h24;
  localparam logic signed [3:0] RADIUS_EXP_MAX = 4'sd2;
  localparam logic [2:0] MAX_CAND_LIMIT = 3'd4;

  cfg_t                                     shadow_r;
  cfg_t                                     shadow_nxt;
  logic       [      IRQ_W-1:0]             irq_status_r;
  logic       [      IRQ_W-1:0]             irq_status_nxt;
  logic       [      IRQ_W-1:0]             irq_enable_r;
  logic       [      IRQ_W-1:0]             irq_enable_nxt;
  logic                                     irq_r;
  logic       [      IRQ_W-1:0]             irq_clear;
  logic       [      IRQ_W-1:0]             irq_event;
  logic       [   COUNTERS-1:0][DATA_W-1:0] count_r;
  logic       [   COUNTERS-1:0][       1:0] count_inc;
  logic                                     stat_clear;
  link_perf_t                               link_perf_r;
  logic       [     DATA_W-1:0]             link_max_r;

  // Write channel
  logic                                     aw_ready_r;
  logic                                     w_ready_r;
  logic                                     aw_held_r;
  logic                                     aw_held_nxt;
  logic       [AXIL_ADDR_W-1:0]             aw_addr_r;
  logic                                     w_held_r;
  logic                                     w_held_nxt;
  logic       [     DATA_W-1:0]             w_data_r;
  logic       [            3:0]             w_strb_r;
  logic                                     b_valid_r;
  logic                                     b_valid_nxt;
  logic       [            1:0]             b_resp_r;
  logic                                     aw_fire;
  logic                                     w_fire;
  logic                                     write_en;
  logic       [AXIL_ADDR_W-1:0]             write_addr;
  logic       [     DATA_W-1:0]             write_data;
  logic       [            3:0]             write_strb;
  logic       [     DATA_W-1:0]             write_mask;
  logic       [     DATA_W-1:0]             write_old;
  /* verilator lint_off UNUSEDSIGNAL */  // no register holds bits 31:27 or 15
  logic       [     DATA_W-1:0]             write_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     write_mapped;

  // Read channel
  logic                                     ar_ready_r;
  logic                                     r_valid_r;
  logic                                     r_valid_nxt;
  logic       [     DATA_W-1:0]             r_data_r;
  logic       [            1:0]             r_resp_r;
  logic                                     ar_fire;
  logic       [     DATA_W-1:0]             read_word;
  logic       [AXIL_ADDR_W-1:0]             read_addr;
  logic                                     read_mapped;

  // Correct an illegal width
  function automatic logic [DIM_W-1:0] fix_width(input logic [DIM_W-1:0] value);
    logic [DIM_W-1:0] aligned;
    aligned = value & ~DIM_W'(3);
    if (aligned < DIM_W'(MIN_WIDTH)) begin
      return DIM_W'(MIN_WIDTH);
    end else if (aligned > DIM_W'(MAX_WIDTH)) begin
      return DIM_W'(MAX_WIDTH);
    end
    return aligned;
  endfunction

  // Correct an illegal height
  function automatic logic [DIM_W-1:0] fix_height(input logic [DIM_W-1:0] value);
    if (value < DIM_W'(MIN_HEIGHT)) begin
      return DIM_W'(MIN_HEIGHT);
    end else if (value > DIM_W'(MAX_HEIGHT)) begin
      return DIM_W'(MAX_HEIGHT);
    end
    return value;
  endfunction

  // Correct a search radius whose exponent is too large
  function automatic fp_t fix_radius(input fp_t value);
    return (value.exponent > RADIUS_EXP_MAX) ? RADIUS_MAX : value;
  endfunction

  // Correct a birth radius above 24 pixels
  function automatic fp_t fix_birth_radius(input fp_t value);
    if ((value.exponent > BIRTH_RADIUS_MAX.exponent)
        || ((value.exponent == BIRTH_RADIUS_MAX.exponent)
            && (value.mantissa > BIRTH_RADIUS_MAX.mantissa))) begin
      return BIRTH_RADIUS_MAX;
    end
    return value;
  endfunction

  // Correct an illegal candidate count
  function automatic logic [2:0] fix_max_cand(input logic [2:0] value);
    if (value == 3'd0) begin
      return 3'd1;
    end else if (value > MAX_CAND_LIMIT) begin
      return MAX_CAND_LIMIT;
    end
    return value;
  endfunction

  // Map an offset to its counter
  function automatic int unsigned counter_index(input logic [AXIL_ADDR_W-1:0] addr);
    unique case (addr)
      ADDR_STAT_FRAMES:     return CNT_FRAMES;
      ADDR_STAT_PEAKS:      return CNT_PEAKS;
      ADDR_STAT_BORN:       return CNT_BORN;
      ADDR_STAT_ENDED:      return CNT_ENDED;
      ADDR_STAT_DROP_FIFO:  return CNT_DROP_FIFO;
      ADDR_STAT_DROP_CAP:   return CNT_DROP_CAP;
      ADDR_STAT_DROP_LINK:  return CNT_DROP_LINK;
      ADDR_STAT_DROP_TABLE: return CNT_DROP_TABLE;
      ADDR_STAT_LATE:       return CNT_LATE;
      ADDR_STAT_INPUT_ERR:  return CNT_INPUT_ERR;
      ADDR_STAT_DROP_LATE:  return CNT_DROP_LATE;
      default:              return CNT_ACCT_LOST;
    endcase
  endfunction

  // Encode a writable register, zero for any other offset
  function automatic logic [DATA_W-1:0] settings_word(input logic [AXIL_ADDR_W-1:0] addr);
    logic [DATA_W-1:0] word;
    word = '0;
    unique case (addr)
      ADDR_CTRL:       word[0] = shadow_r.run;
      ADDR_GEOM0: begin
        word[10:0]  = shadow_r.geom.width;
        word[26:16] = shadow_r.geom.height;
      end
      ADDR_GEOM1:      word[9:0] = shadow_r.geom.black;
      ADDR_DETECT0: begin
        word[0]     = shadow_r.detect.ref16;
        word[5:4]   = shadow_r.detect.guard;
        word[25:16] = shadow_r.detect.min_amp;
      end
      ADDR_DETECT1: begin
        word[6:0]   = shadow_r.detect.censor;
        word[14:8]  = shadow_r.detect.edge_factor;
        word[22:16] = shadow_r.detect.k;
      end
      ADDR_LINK0: begin
        word[6:0]   = shadow_r.link.r1;
        word[14:8]  = shadow_r.link.r2;
        word[22:16] = shadow_r.link.rb;
      end
      ADDR_LINK1: begin
        word[2:0] = shadow_r.link.max_cand;
        word[9:8] = shadow_r.link.gap;
      end
      ADDR_IRQ_ENABLE: word[IRQ_W-1:0] = irq_enable_r;
      default:         ;
    endcase
    return word;
  endfunction

  // Tell mapped offsets from holes
  function automatic logic is_mapped(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr <= ADDR_STAT_CLEAR) || ((addr >= ADDR_STAT_FRAMES) && (addr <= ADDR_STAT_ACCT_LOST));
  endfunction

  // Encode any register for a read
  function automatic logic [DATA_W-1:0] read_value(input logic [AXIL_ADDR_W-1:0] addr);
    unique case (addr)
      ADDR_ID: return APV_ID_VALUE;
      ADDR_IRQ_STATUS: return DATA_W'(irq_status_r);
      ADDR_STAT_TRACKS: return DATA_W'(i_live_tracks);
      ADDR_STAT_FRAMES, ADDR_STAT_PEAKS, ADDR_STAT_BORN, ADDR_STAT_ENDED, ADDR_STAT_DROP_FIFO,
      ADDR_STAT_DROP_CAP, ADDR_STAT_DROP_LINK, ADDR_STAT_DROP_TABLE, ADDR_STAT_LATE,
      ADDR_STAT_INPUT_ERR, ADDR_STAT_DROP_LATE, ADDR_STAT_ACCT_LOST:
      return count_r[counter_index(addr)];
      ADDR_LINK_CYCLES: return link_perf_r.cycles;
      ADDR_LINK_SEARCH: return link_perf_r.search;
      ADDR_LINK_COAST: return link_perf_r.coast;
      ADDR_LINK_UPDATE: return link_perf_r.update;
      ADDR_LINK_TRACKS: return DATA_W'(link_perf_r.tracks);
      ADDR_LINK_MAX: return link_max_r;
      default: return settings_word(addr);
    endcase
  endfunction

  // Accept AW and W in either order, one write at a time
  assign o_axil_awready = aw_ready_r;
  assign o_axil_wready  = w_ready_r;
  assign aw_fire        = i_axil_awvalid && o_axil_awready;
  assign w_fire         = i_axil_wvalid && o_axil_wready;
  assign write_en       = (aw_held_r || aw_fire) && (w_held_r || w_fire);
  assign write_addr     = aw_held_r ? aw_addr_r : {i_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
  assign write_data     = w_held_r ? w_data_r : i_axil_wdata;
  assign write_strb     = w_held_r ? w_strb_r : i_axil_wstrb;

  // Merge the strobed bytes into the current value
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      write_mask[8*i+:8] = {8{write_strb[i]}};
    end
    write_mapped = is_mapped(write_addr);
    write_old    = settings_word(write_addr);
    write_word = (write_old & ~write_mask) | (write_data & write_mask);
  end

  // Apply the write with corrections
  always_comb begin
    shadow_nxt     = shadow_r;
    irq_enable_nxt = irq_enable_r;
    irq_clear      = '0;
    stat_clear     = 1'b0;
    if (write_en) begin
      unique case (write_addr)
        ADDR_CTRL:       shadow_nxt.run = write_word[0];
        ADDR_GEOM0: begin
          shadow_nxt.geom.width  = fix_width(write_word[10:0]);
          shadow_nxt.geom.height = fix_height(write_word[26:16]);
        end
        ADDR_GEOM1:      shadow_nxt.geom.black = write_word[9:0];
        ADDR_DETECT0: begin
          shadow_nxt.detect.ref16   = write_word[0];
          shadow_nxt.detect.guard   = write_word[5:4];
          shadow_nxt.detect.min_amp = write_word[25:16];
        end
        ADDR_DETECT1: begin
          shadow_nxt.detect.censor      = write_word[6:0];
          shadow_nxt.detect.edge_factor = write_word[14:8];
          shadow_nxt.detect.k           = write_word[22:16];
        end
        ADDR_LINK0: begin
          shadow_nxt.link.r1 = fix_radius(write_word[6:0]);
          shadow_nxt.link.r2 = fix_radius(write_word[14:8]);
          shadow_nxt.link.rb = fix_birth_radius(write_word[22:16]);
        end
        ADDR_LINK1: begin
          shadow_nxt.link.max_cand = fix_max_cand(write_word[2:0]);
          shadow_nxt.link.gap      = write_word[9:8];
        end
        ADDR_IRQ_STATUS: irq_clear = write_data[IRQ_W-1:0] & write_mask[IRQ_W-1:0];
        ADDR_IRQ_ENABLE: irq_enable_nxt = write_word[IRQ_W-1:0];
        ADDR_STAT_CLEAR: stat_clear = write_data[0] && write_strb[0];
        default:         ;
      endcase
    end
  end

  // Advance write channel state
  always_comb begin
    aw_held_nxt = aw_held_r;
    w_held_nxt  = w_held_r;
    b_valid_nxt = b_valid_r;
    if (write_en) begin
      aw_held_nxt = 1'b0;
      w_held_nxt  = 1'b0;
      b_valid_nxt = 1'b1;
    end else begin
      if (aw_fire) begin
        aw_held_nxt = 1'b1;
      end
      if (w_fire) begin
        w_held_nxt = 1'b1;
      end
      if (b_valid_r && i_axil_bready) begin
        b_valid_nxt = 1'b0;
      end
    end
  end

  // Register the readies with the state they follow, so that they stay low in the first cycle
  // after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r  <= 1'b0;
      w_held_r   <= 1'b0;
      b_valid_r  <= 1'b0;
      b_resp_r   <= RESP_OKAY;
      aw_ready_r <= 1'b0;
      w_ready_r  <= 1'b0;
    end else begin
      aw_held_r  <= aw_held_nxt;
      w_held_r   <= w_held_nxt;
      b_valid_r  <= b_valid_nxt;
      aw_ready_r <= !aw_held_nxt && !b_valid_nxt;
      w_ready_r  <= !w_held_nxt && !b_valid_nxt;
      if (write_en) begin
        b_resp_r <= write_mapped ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= {i_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // Update shadow registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r.geom.width         <= DIM_W'(RESET_WIDTH);
      shadow_r.geom.height        <= DIM_W'(RESET_HEIGHT);
      shadow_r.geom.black         <= PIX_W'(64);
      shadow_r.detect.ref16       <= 1'b1;
      shadow_r.detect.guard       <= 2'd2;
      shadow_r.detect.censor      <= RESET_CENSOR;
      shadow_r.detect.edge_factor <= RESET_EDGE;
      shadow_r.detect.k           <= RESET_K;
      shadow_r.detect.min_amp     <= PIX_W'(24);
      shadow_r.link.r1            <= RESET_R1;
      shadow_r.link.r2            <= RESET_R2;
      shadow_r.link.rb            <= RESET_RB;
      shadow_r.link.max_cand      <= 3'd4;
      shadow_r.link.gap           <= 2'd1;
      shadow_r.run                <= 1'b0;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  assign o_cfg_next = shadow_r;

  // Collect interrupt events
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_BATCH] = i_stat.batch_done;
    irq_event[IRQ_DROP]  = (i_stat.drop_fifo != '0) || i_stat.drop_cap || i_stat.drop_unlinked
                         || i_stat.drop_table || i_stat.drop_late;
    irq_event[IRQ_LATE] = i_stat.late;
    irq_event[IRQ_INPUT] = i_stat.input_error;
    irq_event[IRQ_ACCT_LOST] = i_stat.acct_lost;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // Send the interrupt from a flop of its own, in step with the status and enable registers
  assign o_irq = irq_r;

  // Gather counter increments
  always_comb begin
    count_inc                 = '0;
    count_inc[CNT_FRAMES]     = 2'(i_stat.frame);
    count_inc[CNT_PEAKS]      = i_stat.peaks;
    count_inc[CNT_BORN]       = 2'(i_stat.born);
    count_inc[CNT_ENDED]      = 2'(i_stat.ended);
    count_inc[CNT_DROP_FIFO]  = i_stat.drop_fifo;
    count_inc[CNT_DROP_CAP]   = 2'(i_stat.drop_cap);
    count_inc[CNT_DROP_LINK]  = 2'(i_stat.drop_unlinked);
    count_inc[CNT_DROP_TABLE] = 2'(i_stat.drop_table);
    count_inc[CNT_LATE]       = 2'(i_stat.late);
    count_inc[CNT_INPUT_ERR]  = 2'(i_stat.input_error);
    count_inc[CNT_DROP_LATE]  = 2'(i_stat.drop_late);
    count_inc[CNT_ACCT_LOST]  = 2'(i_stat.acct_lost);
  end

  // Count with saturation, clear on request
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [DATA_W:0] sum;

    assign sum = {1'b0, count_r[index]} + (DATA_W + 1)'(count_inc[index]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || stat_clear) begin
        count_r[index] <= '0;
      end else if (sum[DATA_W]) begin
        count_r[index] <= '1;
      end else begin
        count_r[index] <= sum[DATA_W-1:0];
      end
    end
  end

  // Keep the figures of the last finished linking
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stat_clear) begin
      link_perf_r <= '0;
      link_max_r  <= '0;
    end else if (i_link_perf_valid) begin
      link_perf_r <= i_link_perf;
      if (i_link_perf.cycles > link_max_r) begin
        link_max_r <= i_link_perf.cycles;
      end
    end
  end

  // Return one read at a time
  assign o_axil_arready = ar_ready_r;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign read_addr = {i_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  assign read_mapped = is_mapped(read_addr);
  assign read_word = read_value(read_addr);

  always_comb begin
    r_valid_nxt = r_valid_r;
    if (ar_fire) begin
      r_valid_nxt = 1'b1;
    end else if (i_axil_rready) begin
      r_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r  <= 1'b0;
      r_resp_r   <= RESP_OKAY;
      ar_ready_r <= 1'b0;
    end else begin
      r_valid_r  <= r_valid_nxt;
      ar_ready_r <= !r_valid_nxt;
      if (ar_fire) begin
        r_resp_r <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      r_data_r <= read_mapped ? read_word : '0;
    end
  end

  // Drive the responses
  assign o_axil_bvalid = b_valid_r;
  assign o_axil_bresp  = b_resp_r;
  assign o_axil_rvalid = r_valid_r;
  assign o_axil_rdata  = r_data_r;
  assign o_axil_rresp  = r_resp_r;

`ifndef SYNTHESIS
  a_irq_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r))
  else $error("apv_regs interrupt flop out of step with status and enable");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("apv_regs write response dropped before it was taken");

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_axil_rvalid && !i_axil_rready
                   |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ))
  else $error("apv_regs read response changed before it was taken");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |-> !b_valid_r)
  else $error("apv_regs write applied while a response was pending");

  a_shadow_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shadow_r.geom.width[1:0] == 2'b00
                   && shadow_r.geom.width >= DIM_W'(MIN_WIDTH)
                   && shadow_r.geom.width <= DIM_W'(MAX_WIDTH)
                   && shadow_r.geom.height >= DIM_W'(MIN_HEIGHT)
                   && shadow_r.geom.height <= DIM_W'(MAX_HEIGHT)
                   && shadow_r.link.max_cand >= 3'd1 && shadow_r.link.max_cand <= MAX_CAND_LIMIT
                   && shadow_r.link.r1.exponent <= RADIUS_EXP_MAX
                   && shadow_r.link.r2.exponent <= RADIUS_EXP_MAX
                   && (fix_birth_radius(
      shadow_r.link.rb
  ) == shadow_r.link.rb))
  else $error("apv_regs shadow holds an illegal value");

  a_link_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_max_r >= link_perf_r.cycles)
  else $error("apv_regs LINK_MAX below LINK_CYCLES");

  a_cfg_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_en |=> $stable(o_cfg_next))
  else $error("apv_regs shadow changed without a write");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_axil_awready && !o_axil_wready
                   && !o_axil_arready && !o_axil_bvalid && !o_axil_rvalid)
  else $error("apv_regs port active in reset or a ready high in the first cycle after it");

  a_ready_state :
  assert property (@(posedge i_clk) i_rst_n |=>
                   (o_axil_awready == (!aw_held_r && !b_valid_r))
                   && (o_axil_wready == (!w_held_r && !b_valid_r))
                   && (o_axil_arready == !r_valid_r))
  else $error("apv_regs ready disagrees with the channel state");

  a_b_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(b_valid_r) |-> $past(write_en))
  else $error("apv_regs write response without a write");

  a_r_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(r_valid_r) |-> $past(ar_fire))
  else $error("apv_regs read response without a read");
`endif

endmodule
