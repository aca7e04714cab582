// Peak FIFO, cap and sub-pixel fit

module apv_fit
  import apv_pkg::*;
  import apv_fit_pkg::*;
#(
    parameter int unsigned MAX_PARTICLES = 8192
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic        [1:0] i_entry_valid,
    input  fifo_entry_t [1:0] i_entry,
    output logic              o_out_valid,
    input  logic              i_out_ready,
    output fit_out_t          o_out,
    output stat_evt_t         o_stat,
    output logic              o_frame_room
);

  localparam int unsigned LOG_W = 12;
  localparam int unsigned OPERAND_W = 16;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned TAKEN_W = $clog2(MAX_PARTICLES + 1);
  localparam int unsigned OUT_PAYLOAD_W = $bits(frame_ctx_t);
  localparam int unsigned EOF_W = $bits(eof_info_t);
  localparam int unsigned POS_SIGNED_W = POS_W + 1;
  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  // Peak FIFO
  logic                                        head_valid;
  fifo_entry_t                                 head;
  logic                                        head_pop;
  logic         [              1:0]            fifo_peaks;
  logic         [              1:0]            fifo_drops;
  peak_t                                       head_peak;
  eof_info_t                                   head_eof;
  fit_eof_t                                    eof_out;

  // Front: cap and logarithms
  front_state_e                                front_state_r;
  front_state_e                                front_state_nxt;
  logic         [      TAKEN_W-1:0]            taken_r;
  logic         [      TAKEN_W-1:0]            taken_nxt;
  logic         [       DROP_W-1:0]            cap_drops_r;
  logic         [       DROP_W-1:0]            cap_drops_nxt;
  logic                                        cap_drop;
  peak_t                                       peak_r;
  logic         [        TAG_W-1:0]            issue_r;
  logic         [        TAG_W-1:0]            issue_nxt;
  logic         [              4:0][LOG_W-1:0] log_r;
  logic                                        log_in_valid;
  logic                                        log_out_valid;
  logic         [        TAG_W-1:0]            log_out_tag;
  logic         [        LOG_W-1:0]            log_out;

  // Job handed from front to back
  logic                                        job_valid_r;
  entry_kind_e                                 job_kind_r;
  logic         [OUT_PAYLOAD_W-1:0]            job_payload_r;
  logic         [          X_W-1:0]            job_x_r;
  logic         [          Y_W-1:0]            job_y_r;
  logic         [        AMP_W-1:0]            job_amp_r;
  logic                                        job_sat_r;
  logic                                        job_fallback_r;
  logic signed  [    OPERAND_W-1:0]            job_num_x_r;
  logic signed  [    OPERAND_W-1:0]            job_den_x_r;
  logic signed  [    OPERAND_W-1:0]            job_num_y_r;
  logic signed  [    OPERAND_W-1:0]            job_den_y_r;
  logic                                        job_load;
  logic                                        job_take;
  logic                                        job_free;
  entry_kind_e                                 job_kind_nxt;
  logic         [OUT_PAYLOAD_W-1:0]            job_payload_nxt;
  logic                                        job_fallback_nxt;
  logic signed  [    OPERAND_W-1:0]            job_num_x_nxt;
  logic signed  [    OPERAND_W-1:0]            job_den_x_nxt;
  logic signed  [    OPERAND_W-1:0]            job_num_y_nxt;
  logic signed  [    OPERAND_W-1:0]            job_den_y_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // the job does not keep the border flag
  peak_t                                       job_peak_nxt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Back: divider, position and output
  back_state_e                                 back_state_r;
  back_state_e                                 back_state_nxt;
  logic                                        div_start;
  logic                                        div_ready;
  logic signed  [    OPERAND_W-1:0]            div_num;
  logic signed  [    OPERAND_W-1:0]            div_den;
  logic                                        div_done;
  logic signed  [     OFFSET_W-1:0]            div_result;
  logic signed  [     OFFSET_W-1:0]            offset_x_r;
  logic signed  [     OFFSET_W-1:0]            offset_y_r;
  logic         [        POS_W-1:0]            limit_x_r;
  logic         [        POS_W-1:0]            limit_y_r;
  logic                                        ctx_load;
  /* verilator lint_off UNUSEDSIGNAL */  // only the frame size is needed for the clamps
  frame_ctx_t                                  job_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed  [ POS_SIGNED_W-1:0]            raw_x;
  logic signed  [ POS_SIGNED_W-1:0]            raw_y;
  logic         [        POS_W-1:0]            pos_x;
  logic         [        POS_W-1:0]            pos_y;
  fit_rec_t                                    record;
  logic                                        out_valid_r;
  fit_out_t                                    out_r;
  logic                                        out_free;
  logic                                        out_load;
  fit_out_t                                    out_nxt;
  stat_evt_t                                   stat_r;
  stat_evt_t                                   stat_nxt;

  apv_fit_fifo #(
      .DEPTH(PEAK_FIFO_DEPTH),
      .PEAKS(PEAK_FIFO_PEAKS)
  ) u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_valid(i_entry_valid),
      .i_entry      (i_entry),
      .o_head_valid (head_valid),
      .o_head       (head),
      .i_head_pop   (head_pop),
      .o_peaks      (fifo_peaks),
      .o_drops      (fifo_drops),
      .o_frame_room (o_frame_room)
  );

  assign head_peak = peak_t'(head.payload);
  assign head_eof  = eof_info_t'(head.payload[EOF_W-1:0]);
  assign job_free  = !job_valid_r || job_take;

  // Sequence the front over the head entry
  always_comb begin
    front_state_nxt = front_state_r;
    taken_nxt = taken_r;
    cap_drops_nxt = cap_drops_r;
    issue_nxt = issue_r;
    head_pop = 1'b0;
    cap_drop = 1'b0;
    log_in_valid = 1'b0;
    job_load = 1'b0;
    job_kind_nxt = head.kind;
    job_payload_nxt = head.payload[OUT_PAYLOAD_W-1:0];
    job_peak_nxt = head_peak;
    job_fallback_nxt = 1'b1;
    job_num_x_nxt    = OPERAND_W'(head_peak.cross_pix[CROSS_RIGHT])
                     - OPERAND_W'(head_peak.cross_pix[CROSS_LEFT]);
    job_den_x_nxt    = OPERAND_W'(head_peak.cross_pix[CROSS_LEFT])
                     + OPERAND_W'(head_peak.cross_pix[CROSS_CENTRE])
                     + OPERAND_W'(head_peak.cross_pix[CROSS_RIGHT]);
    job_num_y_nxt    = OPERAND_W'(head_peak.cross_pix[CROSS_DOWN])
                     - OPERAND_W'(head_peak.cross_pix[CROSS_UP]);
    job_den_y_nxt    = OPERAND_W'(head_peak.cross_pix[CROSS_UP])
                     + OPERAND_W'(head_peak.cross_pix[CROSS_CENTRE])
                     + OPERAND_W'(head_peak.cross_pix[CROSS_DOWN]);

    eof_out.truncated = head_eof.truncated;
    eof_out.fifo_drops = head_eof.fifo_drops;
    eof_out.cap_drops = cap_drops_r;

    unique case (front_state_r)
      FRONT_IDLE: begin
        if (head_valid) begin
          unique case (head.kind)
            ENTRY_PEAK: begin
              if (taken_r >= TAKEN_W'(MAX_PARTICLES)) begin
                head_pop = 1'b1;
                cap_drop = 1'b1;
                if (cap_drops_r != DROP_MAX) begin
                  cap_drops_nxt = cap_drops_r + 1'b1;
                end
              end else if (head_peak.sat || head_peak.border) begin
                if (job_free) begin
                  head_pop  = 1'b1;
                  job_load  = 1'b1;
                  taken_nxt = taken_r + 1'b1;
                end
              end else begin
                head_pop        = 1'b1;
                taken_nxt       = taken_r + 1'b1;
                issue_nxt       = '0;
                front_state_nxt = FRONT_LOG;
              end
            end
            ENTRY_SOF: begin
              if (job_free) begin
                head_pop      = 1'b1;
                job_load      = 1'b1;
                taken_nxt     = '0;
                cap_drops_nxt = '0;
              end
            end
            ENTRY_EOF: begin
              if (job_free) begin
                head_pop = 1'b1;
                job_load = 1'b1;
                job_payload_nxt = OUT_PAYLOAD_W'(eof_out);
              end
            end
            default: begin
              if (job_free) begin
                head_pop = 1'b1;
                job_load = 1'b1;
              end
            end
          endcase
        end
      end

      FRONT_LOG: begin
        log_in_valid = (issue_r <= TAG_W'(CROSS_DOWN));
        if (log_in_valid) begin
          issue_nxt = issue_r + 1'b1;
        end
        if (log_out_valid && (log_out_tag == TAG_W'(CROSS_DOWN))) begin
          front_state_nxt = FRONT_JOB;
        end
      end

      FRONT_JOB: begin
        job_kind_nxt = ENTRY_PEAK;
        job_peak_nxt = peak_r;
        job_fallback_nxt = 1'b0;
        job_num_x_nxt = OPERAND_W'(log_r[CROSS_LEFT]) - OPERAND_W'(log_r[CROSS_RIGHT]);
        job_den_x_nxt    = (OPERAND_W'(log_r[CROSS_LEFT]) + OPERAND_W'(log_r[CROSS_RIGHT])
                          - (OPERAND_W'(log_r[CROSS_CENTRE]) << 1)) << 1;
        job_num_y_nxt = OPERAND_W'(log_r[CROSS_UP]) - OPERAND_W'(log_r[CROSS_DOWN]);
        job_den_y_nxt    = (OPERAND_W'(log_r[CROSS_UP]) + OPERAND_W'(log_r[CROSS_DOWN])
                          - (OPERAND_W'(log_r[CROSS_CENTRE]) << 1)) << 1;
        if (job_free) begin
          job_load        = 1'b1;
          front_state_nxt = FRONT_IDLE;
        end
      end

      default: front_state_nxt = FRONT_IDLE;
    endcase
  end

  apv_fit_log2 #(
      .TAG_W(TAG_W),
      .LOG_W(LOG_W)
  ) u_log2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_in_valid),
      .i_tag  (issue_r),
      .i_value(peak_r.cross_pix[issue_r]),
      .o_valid(log_out_valid),
      .o_tag  (log_out_tag),
      .o_log  (log_out)
  );

  // Update front state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_state_r <= FRONT_IDLE;
      taken_r       <= '0;
      cap_drops_r   <= '0;
      issue_r       <= '0;
    end else begin
      front_state_r <= front_state_nxt;
      taken_r       <= taken_nxt;
      cap_drops_r   <= cap_drops_nxt;
      issue_r       <= issue_nxt;
    end
  end

  // Capture the peak and its logarithms
  always_ff @(posedge i_clk) begin
    if (head_pop && (front_state_nxt == FRONT_LOG)) begin
      peak_r <= head_peak;
    end
    if (log_out_valid) begin
      log_r[log_out_tag] <= log_out;
    end
  end

  // Hold the job until the back has finished it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else if (job_load) begin
      job_valid_r <= 1'b1;
    end else if (job_take) begin
      job_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_kind_r     <= job_kind_nxt;
      job_payload_r  <= job_payload_nxt;
      job_x_r        <= job_peak_nxt.x;
      job_y_r        <= job_peak_nxt.y;
      job_amp_r      <= job_peak_nxt.cross_pix[CROSS_CENTRE];
      job_sat_r      <= job_peak_nxt.sat;
      job_fallback_r <= job_fallback_nxt;
      job_num_x_r    <= job_num_x_nxt;
      job_den_x_r    <= job_den_x_nxt;
      job_num_y_r    <= job_num_y_nxt;
      job_den_y_r    <= job_den_y_nxt;
    end
  end

  // Clamp a fitted position into the frame
  function automatic logic [POS_W-1:0] clamp_position(input logic signed [POS_SIGNED_W-1:0] value,
                                                      input logic [POS_W-1:0] limit);
    if (value < 0) begin
      return '0;
    end else if (value > $signed({1'b0, limit})) begin
      return limit;
    end else begin
      return value[POS_W-1:0];
    end
  endfunction

  assign job_ctx = frame_ctx_t'(job_payload_r);
  assign raw_x = $signed({1'b0, job_x_r, FRAC_W'(0)}) + POS_SIGNED_W'(offset_x_r);
  assign raw_y = $signed(POS_SIGNED_W'({job_y_r, FRAC_W'(0)})) + POS_SIGNED_W'(offset_y_r);
  assign pos_x = clamp_position(raw_x, limit_x_r);
  assign pos_y = clamp_position(raw_y, limit_y_r);
  assign out_free = !out_valid_r || i_out_ready;

  always_comb begin
    record.x        = pos_x;
    record.y        = pos_y;
    record.amp      = job_amp_r;
    record.sat      = job_sat_r;
    record.fallback = job_fallback_r;
  end

  // Sequence the back over the job
  always_comb begin
    back_state_nxt  = back_state_r;
    div_start       = 1'b0;
    div_num         = job_num_x_r;
    div_den         = job_den_x_r;
    job_take        = 1'b0;
    out_load        = 1'b0;
    ctx_load        = 1'b0;
    out_nxt.kind    = job_kind_r;
    out_nxt.payload = job_payload_r;

    unique case (back_state_r)
      BACK_IDLE: begin
        if (job_valid_r) begin
          if (job_kind_r == ENTRY_PEAK) begin
            div_start      = 1'b1;
            back_state_nxt = BACK_DIV_X;
          end else if (out_free) begin
            out_load = 1'b1;
            job_take = 1'b1;
            ctx_load = (job_kind_r == ENTRY_SOF);
          end
        end
      end

      BACK_DIV_X: begin
        div_num = job_num_y_r;
        div_den = job_den_y_r;
        if (div_done) begin
          div_start      = 1'b1;
          back_state_nxt = BACK_DIV_Y;
        end
      end

      BACK_DIV_Y: begin
        if (div_done) begin
          back_state_nxt = BACK_POS;
        end
      end

      BACK_POS: begin
        out_nxt.payload = OUT_PAYLOAD_W'(record);
        if (out_free) begin
          out_load       = 1'b1;
          job_take       = 1'b1;
          back_state_nxt = BACK_IDLE;
        end
      end

      default: back_state_nxt = BACK_IDLE;
    endcase
  end

  apv_fit_div #(
      .OPERAND_W(OPERAND_W),
      .RESULT_W (OFFSET_W)
  ) u_div (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (div_start),
      .o_ready (div_ready),
      .i_num   (div_num),
      .i_den   (div_den),
      .o_done  (div_done),
      .o_result(div_result)
  );

  // Update back state and the frame limits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_state_r <= BACK_IDLE;
      limit_x_r    <= '0;
      limit_y_r    <= '0;
    end else begin
      back_state_r <= back_state_nxt;
      if (ctx_load) begin
        limit_x_r <= (job_ctx.width == '0) ? '0 : POS_W'(job_ctx.width - 1'b1) << FRAC_W;
        limit_y_r <= (job_ctx.height == '0) ? '0 : POS_W'(job_ctx.height - 1'b1) << FRAC_W;
      end
    end
  end

  // Keep the axis offsets
  always_ff @(posedge i_clk) begin
    if (div_done && (back_state_r == BACK_DIV_X)) begin
      offset_x_r <= div_result;
    end
    if (div_done && (back_state_r == BACK_DIV_Y)) begin
      offset_y_r <= div_result;
    end
  end

  // Hold the output until it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= out_nxt;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out       = out_r;

  // Report counter events
  always_comb begin
    stat_nxt           = '0;
    stat_nxt.peaks     = fifo_peaks;
    stat_nxt.drop_fifo = fifo_drops;
    stat_nxt.drop_cap  = cap_drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= stat_nxt;
    end
  end

  assign o_stat = stat_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out
  ))
  else $error("apv_fit output changed under back-pressure");

  a_cap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r <= TAKEN_W'(MAX_PARTICLES))
  else $error("apv_fit cap counter above MAX_PARTICLES");

  a_job_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> job_valid_r)
  else $error("apv_fit job taken while empty");

  a_div_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> div_ready)
  else $error("apv_fit divider started while busy");

  a_job_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_load |-> job_free)
  else $error("apv_fit job loaded over one not yet taken");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_valid_r && !job_take |=> job_valid_r && $stable(
      {job_kind_r, job_payload_r, job_num_x_r, job_den_x_r, job_num_y_r, job_den_y_r}
  ))
  else $error("apv_fit job changed before the back took it");

  a_log_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   log_out_valid |-> front_state_r == FRONT_LOG)
  else $error("apv_fit logarithm arrived outside the log phase");
`endif

endmodule
