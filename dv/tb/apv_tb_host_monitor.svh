// Register and host port monitor

class apv_tb_host_monitor;

  localparam int MAX_TRACKS = 8192;
  localparam int SATURATED = 65535;

  virtual apv_tb_axil_if axil;
  virtual apv_tb_rec_if rec;

  // Shadow set and interrupt enable, as the writes so far leave them
  bit [31:0] value[bit [7:0]];

  // Address and data accepted on their own, and writes not yet answered
  bit [7:0] aw_addr[$];
  bit [31:0] w_data[$];
  bit [3:0] w_strb[$];
  bit [7:0] pending_addr[$];
  longint unsigned pending_edge[$];

  // Reads accepted and not yet answered, oldest first
  bit [7:0] read_addr[$];
  longint unsigned read_edge[$];
  bit [31:0] read_expected[$];
  bit read_checked[$];
  bit [31:0] read_floor[$];
  bit [4:0] read_irq_known[$];
  bit [4:0] read_enable[$];
  bit read_irq[$];

  // Records the host has taken since reset
  longint unsigned edges;
  longint unsigned edges_since_reset;
  bit record_second;
  bit [63:0] record_beat0;
  int batch_records;
  int new_records;
  int end_records;
  int late_end_records;
  int batches;
  int processed_batches;
  int lost_batches;
  longint unsigned peaks_reported;
  longint unsigned link_drops_reported;
  longint unsigned detection_drops_reported;
  int live;
  int live_at_batch_start;
  int live_at_last_batch_start;
  bit last_batch_first_frame;
  bit next_batch_first_frame;
  bit [4:0] irq_events;
  longint unsigned irq_event_edge[5];

  // Host writes since reset that make a value unknown or restart a comparison
  bit stat_cleared;
  bit [4:0] irq_cleared;
  longint unsigned enable_edge;
  longint unsigned clear_edge;
  bit [31:0] last_counter[bit [7:0]];
  int same_cycle_accesses;
  int reads_checked;

  function new(virtual apv_tb_axil_if axil, virtual apv_tb_rec_if rec);
    this.axil = axil;
    this.rec  = rec;
    clear();
  endfunction

  static function bit [31:0] reset_value(bit [7:0] word);
    case (word)
      8'h04:   return 32'h0000_0000;
      8'h08:   return 32'h0400_0500;
      8'h0C:   return 32'h0000_0040;
      8'h10:   return 32'h0018_0021;
      8'h14:   return 32'h0014_100C;
      8'h18:   return 32'h0022_0A14;
      8'h1C:   return 32'h0000_0104;
      default: return 32'h0000_0000;
    endcase
  endfunction

  static function bit [31:0] field_mask(bit [7:0] word);
    case (word)
      8'h04:   return 32'h0000_0001;
      8'h08:   return 32'h07FF_07FF;
      8'h0C:   return 32'h0000_03FF;
      8'h10:   return 32'h03FF_0031;
      8'h14:   return 32'h007F_7F7F;
      8'h18:   return 32'h007F_7F7F;
      8'h1C:   return 32'h0000_0307;
      8'h24:   return 32'h0000_001F;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // Registers whose read value the writes alone decide
  static function bit written_only(bit [7:0] word);
    return word inside {8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h24, 8'h28} ||
        expected_resp(word) == RESP_SLVERR;
  endfunction

  // Counters that only rise between resets and clears
  static function bit rising(bit [7:0] word);
    return (word >= 8'h40 && word <= 8'h6C && word != 8'h48) || word inside {8'h84, 8'h88};
  endfunction

  static function bit [6:0] correct_radius(bit [6:0] code, bit bin_radius);
    bit signed [3:0] exponent;
    exponent = code[6:3];
    if (!bin_radius && exponent > 2) return 7'h17;
    if (bin_radius && (exponent > 4 || (exponent == 4 && code[2:0] > 3'd4))) return 7'h24;
    return code;
  endfunction

  // Write-time corrections of the interface specification
  static function bit [31:0] correct(bit [7:0] word, bit [31:0] merged);
    bit [10:0] width;
    bit [10:0] height;
    bit [ 2:0] max_cand;

    merged &= field_mask(word);
    case (word)
      8'h08: begin
        width  = merged[10:0] & ~11'd3;
        height = merged[26:16];
        if (width < 11'd64) width = 11'd64;
        if (width > 11'd1280) width = 11'd1280;
        if (height < 11'd16) height = 11'd16;
        if (height > 11'd1024) height = 11'd1024;
        merged[10:0]  = width;
        merged[26:16] = height;
      end
      8'h18: begin
        merged[6:0]   = correct_radius(merged[6:0], 1'b0);
        merged[14:8]  = correct_radius(merged[14:8], 1'b0);
        merged[22:16] = correct_radius(merged[22:16], 1'b1);
      end
      8'h1C: begin
        max_cand = merged[2:0];
        if (max_cand == 3'd0) max_cand = 3'd1;
        if (max_cand > 3'd4) max_cand = 3'd4;
        merged[2:0] = max_cand;
      end
      default: ;
    endcase
    return merged;
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function void clear();
    value.delete();
    value[8'h00] = 32'h4150_5610;
    for (int word = 4; word <= 8'h24; word += 4) begin
      if (field_mask(8'(word)) != 0) value[8'(word)] = reset_value(8'(word));
    end
    aw_addr.delete();
    w_data.delete();
    w_strb.delete();
    pending_addr.delete();
    pending_edge.delete();
    read_addr.delete();
    read_edge.delete();
    read_expected.delete();
    read_checked.delete();
    read_floor.delete();
    read_irq_known.delete();
    read_enable.delete();
    read_irq.delete();
    edges_since_reset = 0;
    record_second = 1'b0;
    batch_records = 0;
    new_records = 0;
    end_records = 0;
    late_end_records = 0;
    batches = 0;
    processed_batches = 0;
    lost_batches = 0;
    peaks_reported = 0;
    link_drops_reported = 0;
    detection_drops_reported = 0;
    live = 0;
    live_at_batch_start = 0;
    live_at_last_batch_start = 0;
    last_batch_first_frame = 1'b0;
    next_batch_first_frame = 1'b1;
    irq_events = '0;
    stat_cleared = 1'b0;
    irq_cleared = '0;
    enable_edge = 0;
    clear_edge = 0;
    last_counter.delete();
  endfunction

  // Least value a counter may read, from the records the host has taken
  function bit [31:0] counter_floor(bit [7:0] word);
    if (stat_cleared) return 32'h0;
    case (word)
      8'h40:   return 32'(processed_batches);
      8'h44:   return 32'(peaks_reported);
      8'h4C:   return 32'(new_records);
      8'h50:   return 32'(end_records);
      8'h5C:   return 32'(link_drops_reported);
      8'h64:   return 32'(late_end_records);
      8'h88:   return 32'(lost_batches);
      default: return 32'h0;
    endcase
  endfunction

  // Interrupt causes that the records taken before this edge prove, with no clearing write since reset
  function bit [4:0] proven_irq();
    bit [4:0] bits;
    for (int b = 0; b < 5; b++) begin
      bits[b] = irq_events[b] && !irq_cleared[b] && irq_event_edge[b] < edges;
    end
    return bits;
  endfunction

  // A read sees every write accepted in an earlier cycle, and none accepted in its own
  function void accept_read(bit [7:0] addr);
    bit [7:0] word;

    word = addr & 8'hFC;
    read_addr.push_back(addr);
    read_edge.push_back(edges);
    read_expected.push_back(value.exists(word) ? value[word] : 32'h0);
    read_checked.push_back(written_only(word));
    read_floor.push_back(counter_floor(word));
    read_irq_known.push_back(proven_irq());
    read_enable.push_back(value[8'h24][4:0]);
    read_irq.push_back(axil.irq);
  endfunction

  function void accept_write();
    bit [ 7:0] word;
    bit [31:0] old;
    bit [31:0] mask;

    word = aw_addr.pop_front() & 8'hFC;
    pending_addr.push_back(word);
    pending_edge.push_back(edges);
    old  = value.exists(word) ? value[word] : 32'h0;
    mask = strobe_mask(w_strb[0]);
    if (field_mask(word) != 0) value[word] = correct(word, (old & ~mask) | (w_data[0] & mask));
    if (word == 8'h24) enable_edge = edges;
    if (word == 8'h20 && w_strb[0]) irq_cleared |= w_data[0][4:0];
    if (word == 8'h28 && w_strb[0] && w_data[0][0]) begin
      stat_cleared = 1'b1;
      clear_edge   = edges;
      last_counter.delete();
    end
    if (read_edge.size() > 0 && read_edge[$] == edges && (read_addr[$] & 8'hFC) == word)
      same_cycle_accesses++;
    void'(w_data.pop_front());
    void'(w_strb.pop_front());
  endfunction

  function void answer_read(bit [31:0] data, bit [1:0] resp);
    bit [7:0] addr;
    bit [7:0] word;
    longint unsigned accepted;
    bit [31:0] expected;
    bit checked;
    bit [31:0] floor_value;
    bit [4:0] known;
    bit [4:0] enable;
    bit irq_then;

    if (read_addr.size() == 0) fail("AXI4-Lite: read data without a read address");
    addr = read_addr.pop_front();
    word = addr & 8'hFC;
    accepted = read_edge.pop_front();
    expected = read_expected.pop_front();
    checked = read_checked.pop_front();
    floor_value = read_floor.pop_front();
    known = read_irq_known.pop_front() & ~irq_cleared;
    enable = read_enable.pop_front();
    irq_then = read_irq.pop_front();
    reads_checked++;
    if (resp != expected_resp(addr)) begin
      fail(
          $sformatf(
          "AXI4-Lite: read 0x%02h answered RRESP %0d, expected %0d", addr, resp, expected_resp(addr)
          ));
    end

    // Shadow, enable, ID, STAT_CLEAR and unmapped words
    if (checked) begin
      if (data != expected) begin
        fail($sformatf(
             "register 0x%02h reads 0x%08h, the writes so far give 0x%08h", addr, data, expected));
      end
      return;
    end

    // Interrupt status, and o_irq in the cycle the read was accepted
    if (word == 8'h20) begin
      if (data[31:5] != '0) fail($sformatf("IRQ_STATUS reads 0x%08h, bits 31:5 set", data));
      if ((known & ~data[4:0]) != '0) begin
        fail($sformatf(
             "IRQ_STATUS reads 0x%08h, but the records taken already set bits 0x%02h", data, known
             ));
      end
      if (irq_then != ((data[4:0] & enable) != '0)) begin
        fail($sformatf(
             "o_irq was %0d when IRQ_STATUS 0x%02h was read with IRQ_ENABLE 0x%02h",
             irq_then,
             data,
             enable
             ));
      end
      return;
    end

    // Live track counts
    if (word inside {8'h48, 8'h80} && data > MAX_TRACKS) begin
      fail($sformatf("register 0x%02h reads %0d live tracks, above MAX_TRACKS", addr, data));
    end

    // Counters rise between clears and never fall behind the records, except across a clear
    if (rising(word) && clear_edge < accepted) begin
      if (data < floor_value) begin
        fail($sformatf(
             "counter 0x%02h reads %0d, below the %0d events of the records taken",
             addr,
             data,
             floor_value
             ));
      end
      if (last_counter.exists(word) && data < last_counter[word]) begin
        fail($sformatf(
             "counter 0x%02h reads %0d after %0d, with no clear or reset between",
             addr,
             data,
             last_counter[word]
             ));
      end
      last_counter[word] = data;
    end
  endfunction

  function void answer_write(bit [1:0] resp);
    if (pending_addr.size() == 0) fail("AXI4-Lite: write response without a write");
    if (resp != expected_resp(pending_addr[0])) begin
      fail($sformatf(
           "AXI4-Lite: write 0x%02h answered BRESP %0d, expected %0d",
           pending_addr[0],
           resp,
           expected_resp(
               pending_addr[0]
           )
           ));
    end
    void'(pending_addr.pop_front());
    void'(pending_edge.pop_front());
  endfunction

  // Follow one record the host has taken
  function void take_record(bit [63:0] beat0, bit [63:0] beat1);
    bit [3:0] kind;
    bit [3:0] flags;
    int stored;
    int link_drops;
    int detection_drops;

    kind  = beat0[63:60];
    flags = beat0[59:56];
    batch_records++;
    case (kind)
      4'd2: begin
        new_records++;
        live++;
      end
      4'd3: begin
        end_records++;
        live--;
        if (flags == 4'd2) begin
          late_end_records++;
          note_irq(2);
        end
      end
      4'd4: begin
        stored = int'(beat1[15:0]);
        link_drops = int'(beat0[15:0]);
        detection_drops = int'(beat0[31:16]);
        note_irq(0);
        batches++;
        if (!flags[2]) processed_batches++;
        if (flags[3]) begin
          lost_batches++;
          note_irq(4);
        end
        if (link_drops > 0 || detection_drops > 0) note_irq(1);
        if (link_drops != SATURATED) link_drops_reported += link_drops;
        if (detection_drops != SATURATED) detection_drops_reported += detection_drops;
        if (!flags[2] && !flags[3] && stored != SATURATED && detection_drops != SATURATED)
          peaks_reported += stored + detection_drops;
        live_at_last_batch_start = live_at_batch_start;
        live_at_batch_start = live;
        last_batch_first_frame = next_batch_first_frame;
        next_batch_first_frame = flags[2];
        batch_records = 0;
      end
      default: ;
    endcase
  endfunction

  function void note_irq(int b);
    if (!irq_events[b]) irq_event_edge[b] = edges;
    irq_events[b] = 1'b1;
  endfunction

  // Sample both ports at every edge
  task run();
    bit [4:0] proven;
    bit [4:0] enable;

    forever begin
      @(posedge axil.clk);
      edges++;
      if (!axil.rst_n) begin
        if (read_addr.size() > 0 || pending_addr.size() > 0) begin
          note($sformatf(
               "monitor: reset drops %0d reads and %0d writes in flight",
               read_addr.size(),
               pending_addr.size()
               ));
        end
        clear();
        continue;
      end
      edges_since_reset++;

      // Responses first, since a request in this cycle cannot be answered in it
      if (axil.rvalid && read_addr.size() == 0) fail("AXI4-Lite: RVALID with no read outstanding");
      if (axil.bvalid && pending_addr.size() == 0)
        fail("AXI4-Lite: BVALID with no write outstanding");
      if (pending_edge.size() > 0 && pending_edge[$] == edges - 1 && !axil.bvalid) begin
        fail($sformatf(
             "AXI4-Lite: BVALID low in the cycle after the write of 0x%02h was taken",
             pending_addr[$]
             ));
      end
      if (axil.rvalid && axil.rready) answer_read(axil.rdata, axil.rresp);
      if (axil.bvalid && axil.bready) answer_write(axil.bresp);

      // Requests, reads first, since a read sees none of the writes taken in its own cycle
      if (axil.arvalid && axil.arready) accept_read(axil.araddr);
      if (axil.awvalid && axil.awready) aw_addr.push_back(axil.awaddr);
      if (axil.wvalid && axil.wready) begin
        w_data.push_back(axil.wdata);
        w_strb.push_back(axil.wstrb);
      end
      while (aw_addr.size() > 0 && w_data.size() > 0) accept_write();

      // Record beats
      if (rec.tvalid && rec.tready) begin
        if (!record_second) record_beat0 = rec.tdata;
        else take_record(record_beat0, rec.tdata);
        record_second = !record_second;
      end

      // Interrupt level against the enable and the causes that the records prove
      enable = value[8'h24][4:0];
      if (edges_since_reset > 1 && enable_edge < edges) begin
        if (enable == '0 && axil.irq) fail("o_irq is high while IRQ_ENABLE is 0");
        proven = proven_irq();
        if ((proven & enable) != '0 && !axil.irq) begin
          fail($sformatf(
               "o_irq is low, but IRQ_ENABLE is 0x%02h and the records set causes 0x%02h",
               enable,
               proven
               ));
        end
      end
    end
  endtask

endclass
