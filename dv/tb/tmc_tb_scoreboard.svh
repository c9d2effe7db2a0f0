// Checks every response against the reference model and keeps the event counts for coverage
class tmc_tb_scoreboard;
  tmc_tb_config    cfg;
  tmc_tb_ref_model model;
  tmc_tb_coverage  coverage;

  // host reads waiting for a DRAM read of their line, by DRAM location
  longint          host_reads[int]                              [dram_key_t] [$];
  bit              from_dram[longint][longint];
  int              writes_since_dram[int]                       [dram_key_t];
  bit              partial_pending[int]                         [dram_key_t];
  bit              poison_lines[int]                            [dram_key_t];

  // bytes each open read has returned, by read and line, for the line check
  line_data_t      seen_data[longint][longint];
  line_mask_t      seen_mask[longint][longint];
  longint          lines_checked;
  longint          lines_by_port[NUM_PORTS];

  // Host writes by subchannel for the write batch check: AW cycles of the lines not yet
  // written, lines accepted and answered, and whether a line met a queued one. Reads by AR
  // cycle and port, and the read lines each port has outstanding. A read that may be
  // forwarded from a write is left out of read_accept_cycle.
  longint          host_write_cycles[int]                       [dram_key_t] [$];
  longint          host_writes_in[int];
  longint          host_writes_answered[int];
  bit              host_merge_seen[int];
  longint          read_accept_cycle[longint];
  int              read_port[longint];
  int              port_read_lines[int];

  // totals
  longint          reads_done;
  longint          writes_done;
  longint          read_lines;
  longint          write_lines;
  longint          errors_seen                 [tmc_axi_resp_e];
  longint          events                      [    tb_event_e];
  longint          latency_sum;
  longint          last_response;
  longint          trace_line;
  dram_key_t       trace_key;
  int              trace_sc;

  function new(tmc_tb_config cfg, tmc_tb_ref_model model, tmc_tb_coverage coverage);
    this.cfg              = cfg;
    this.model            = model;
    this.coverage         = coverage;
    events[EVENT_FORWARD] = 0;
    events[EVENT_MERGE]   = 0;
    events[EVENT_RMW]     = 0;
    trace_line            = -1;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      host_writes_in[sc]       = 0;
      host_writes_answered[sc] = 0;
      host_merge_seen[sc]      = 0;
    end
    void'($value$plusargs("trace_line=%h", trace_line));
  endfunction

  function void trace(longint line, string message);
    if (line == trace_line) tmc_tb_log::info($sformatf("line %0h: %s", line, message));
  endfunction

  // the map is known only once the run is configured
  function void trace_dram(int sc, dram_key_t key, string message);
    if (trace_line >= 0) begin
      dram_loc_t loc = cfg.decode(trace_line);
      trace_key = tmc_tb_config::key_of(loc.addr);
      trace_sc  = loc.sc;
    end
    if (trace_line >= 0 && sc == trace_sc && key == trace_key)
      tmc_tb_log::info($sformatf("line %0h: %s", trace_line, message));
  endfunction

  function void flush();
    host_reads.delete();
    from_dram.delete();
    writes_since_dram.delete();
    partial_pending.delete();
    model.open_reads.delete();
    seen_data.delete();
    seen_mask.delete();
    host_write_cycles.delete();
    read_accept_cycle.delete();
    read_port.delete();
    port_read_lines.delete();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      host_writes_in[sc]       = 0;
      host_writes_answered[sc] = 0;
      host_merge_seen[sc]      = 0;
    end
  endfunction

  // line data and mask that a write burst gives each of its lines
  function void write_lines_of(tmc_tb_axi_txn txn, ref line_data_t data[longint],
                               ref line_mask_t mask[longint]);
    data.delete();
    mask.delete();
    for (int n = 0; n <= txn.len; n++) begin
      longint first;
      int     count;
      longint line;
      txn.beat_span(n, first, count);
      line = first >> 6;
      if (!data.exists(line)) begin
        data[line] = '0;
        mask[line] = '0;
      end
      for (int b = 0; b < count; b++) begin
        longint byte_address = first + b;
        int     lane = int'(byte_address % AXI_STRB_W);
        int     offset = int'(byte_address % LINE_BYTES);
        if (!txn.wstrb[n][lane]) continue;
        data[line][8*offset+:8] = txn.wdata[n][8*lane+:8];
        mask[line][offset]      = 1'b1;
      end
    end
  endfunction

  function void write_accepted(tmc_tb_axi_txn txn, longint cycle);
    line_data_t data   [longint];
    line_mask_t mask   [longint];
    longint     touched[$];
    txn.expected = txn.response(cfg.capacity_lines);
    coverage.sample_burst(1, txn.burst, txn.size, txn.len, txn.lock,
                          txn.addr % txn.bytes_per_beat() != 0, int'(cfg.qos_class[2*txn.qos+:2]));
    if (txn.expected != AXI_RESP_OKAY) return;
    write_lines_of(txn, data, mask);
    txn.lines(touched);
    foreach (touched[i]) begin
      longint    line = touched[i];
      dram_loc_t loc = cfg.decode(line);
      dram_key_t key = tmc_tb_config::key_of(loc.addr);
      model.add_write(txn.uid, txn.port, line, cycle, data[line], mask[line]);
      trace(line, $sformatf("AW data %0h mask %0h, %s", data[line], mask[line], txn.describe()));
      if (!writes_since_dram[loc.sc].exists(key)) writes_since_dram[loc.sc][key] = 0;
      writes_since_dram[loc.sc][key]++;
      if (!(&mask[line])) partial_pending[loc.sc][key] = 1;
      write_lines++;
      if (host_write_cycles[loc.sc].exists(key) && host_write_cycles[loc.sc][key].size() > 0)
        host_merge_seen[loc.sc] = 1;
      host_write_cycles[loc.sc][key].push_back(cycle);
      host_writes_in[loc.sc]++;
      if (host_reads[loc.sc].exists(key))
        foreach (host_reads[loc.sc][key][i]) read_accept_cycle.delete(host_reads[loc.sc][key][i]);
    end
  endfunction

  function void write_response(tmc_tb_axi_txn txn, longint cycle);
    longint touched[$];
    if (txn.bresp != txn.expected)
      tmc_tb_log::fail(
        $sformatf("B response %0d, expected %0d, %s", txn.bresp, txn.expected, txn.describe()));
    coverage.sample_response(1, txn.bresp);
    writes_done++;
    last_response = cycle;
    if (txn.expected != AXI_RESP_OKAY) return;
    txn.lines(touched);
    foreach (touched[i]) begin
      host_writes_answered[cfg.decode(touched[i]).sc]++;
      model.complete_write(txn.uid, touched[i], cycle);
      trace(touched[i], $sformatf("B, %s", txn.describe()));
    end
  endfunction

  function void read_accepted(tmc_tb_axi_txn txn, longint cycle);
    longint touched[$];
    txn.expected = txn.response(cfg.capacity_lines);
    coverage.sample_burst(0, txn.burst, txn.size, txn.len, txn.lock,
                          txn.addr % txn.bytes_per_beat() != 0, int'(cfg.qos_class[2*txn.qos+:2]));
    model.read_opened(txn.uid, cycle);
    if (txn.expected != AXI_RESP_OKAY) return;
    txn.lines(touched);
    read_accept_cycle[txn.uid] = cycle;
    read_port[txn.uid]         = txn.port;
    if (!port_read_lines.exists(txn.port)) port_read_lines[txn.port] = 0;
    port_read_lines[txn.port] += touched.size();
    foreach (touched[i]) begin
      dram_loc_t loc = cfg.decode(touched[i]);
      dram_key_t key = tmc_tb_config::key_of(loc.addr);
      if (host_write_cycles[loc.sc].exists(key) && host_write_cycles[loc.sc][key].size() > 0)
        read_accept_cycle.delete(txn.uid);
      trace(touched[i], {"AR ", txn.describe()});
      host_reads[loc.sc][tmc_tb_config::key_of(loc.addr)].push_back(txn.uid);
      read_lines++;
    end
  endfunction

  function void read_beat(tmc_tb_axi_txn txn, int n, logic [AXI_DATA_W-1:0] data, logic [1:0] resp,
                          longint cycle);
    longint    first;
    int        count;
    longint    line;
    dram_loc_t loc;
    int        rule;
    txn.beat_span(n, first, count);
    line = first >> 6;
    coverage.sample_response(0, resp);
    if (txn.expected != AXI_RESP_OKAY) begin
      if (resp != txn.expected || data != '0)
        tmc_tb_log::fail($sformatf(
                         "R beat %0d resp %0d data %0s, expected resp %0d with zero data, %s",
                         n,
                         resp,
                         data == '0 ? "zero" : "nonzero",
                         txn.expected,
                         txn.describe()
                         ));
      return;
    end
    loc  = cfg.decode(line);
    rule = model.line_rule(line, loc.sc, txn.t_start);
    trace(line, $sformatf("R beat %0d data %0h resp %0d, %s", n, data, resp, txn.describe()));
    case (rule)
      0:
      if (resp != AXI_RESP_OKAY)
        tmc_tb_log::fail(
          $sformatf(
          "R beat %0d resp %0d, expected OKAY, line %0h, %s", n, resp, line, txn.describe()));
      1: begin
        if (resp != AXI_RESP_SLVERR)
          tmc_tb_log::fail(
            $sformatf(
            "R beat %0d resp %0d, expected SLVERR, line %0h, %s", n, resp, line, txn.describe()));
        return;
      end
      2: begin
        if (!(resp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}))
          tmc_tb_log::fail($sformatf("R beat %0d resp %0d, %s", n, resp, txn.describe()));
        return;
      end
      default: begin
        if (resp == AXI_RESP_SLVERR) return;
        if (resp != AXI_RESP_OKAY)
          tmc_tb_log::fail($sformatf("R beat %0d resp %0d, %s", n, resp, txn.describe()));
      end
    endcase
    for (int b = 0; b < count; b++) begin
      longint       byte_address = first + b;
      int           lane = int'(byte_address % AXI_STRB_W);
      int           offset = int'(byte_address % LINE_BYTES);
      byte unsigned value = data[8*lane+:8];
      byte unsigned values                                   [$];
      model.allowed(line, offset, txn.t_start, cycle, values);
      if (!seen_mask[txn.uid].exists(line)) begin
        seen_data[txn.uid][line] = '0;
        seen_mask[txn.uid][line] = '0;
      end
      seen_data[txn.uid][line][8*offset+:8] = value;
      seen_mask[txn.uid][line][offset]      = 1'b1;
      if (!(value inside {values})) begin
        string list = "";
        foreach (values[i]) list = {list, $sformatf(" %02h", values[i])};
        tmc_tb_log::fail($sformatf(
                         "R beat %0d byte %010h is %02h, allowed:%s, %s",
                         n,
                         byte_address,
                         value,
                         list,
                         txn.describe()
                         ));
      end
    end
  endfunction

  function void read_done(tmc_tb_axi_txn txn, longint cycle);
    longint touched[$];
    check_lines(txn, cycle);
    model.read_closed(txn.uid);
    read_accept_cycle.delete(txn.uid);
    if (read_port.exists(txn.uid)) begin
      txn.lines(touched);
      port_read_lines[txn.port] -= touched.size();
      touched.delete();
      read_port.delete(txn.uid);
    end
    reads_done++;
    if (txn.expected == AXI_RESP_OKAY) lines_by_port[txn.port] += txn.len / 2 + 1;
    last_response = cycle;
    if (txn.expected != AXI_RESP_OKAY) return;
    txn.lines(touched);
    foreach (touched[i]) begin
      dram_loc_t loc = cfg.decode(touched[i]);
      dram_key_t key = tmc_tb_config::key_of(loc.addr);
      if (host_reads[loc.sc].exists(key)) begin
        foreach (host_reads[loc.sc][key][j])
        if (host_reads[loc.sc][key][j] == txn.uid) begin
          host_reads[loc.sc][key].delete(j);
          if (txn.rresp[0] == AXI_RESP_OKAY) note_event(EVENT_FORWARD);
          break;
        end
        if (host_reads[loc.sc][key].size() == 0) host_reads[loc.sc].delete(key);
      end
    end
  endfunction

  // every line of a finished read burst as a whole
  function void check_lines(tmc_tb_axi_txn txn, longint cycle);
    if (!seen_mask.exists(txn.uid)) return;
    foreach (seen_mask[txn.uid][line]) begin
      string reason = model.torn(line, txn.t_start, cycle, seen_data[txn.uid][line],
                                 seen_mask[txn.uid][line]);
      if (reason != "") tmc_tb_log::fail({reason, ", ", txn.describe()});
      lines_checked++;
    end
    seen_data.delete(txn.uid);
    seen_mask.delete(txn.uid);
  endfunction

  // DRAM commands seen by the PHY models, for the forward, merge and RMW events
  // a read of a line with a partial write pending and no host read waiting for it
  function bit fill_read(int sc, dram_key_t key);
    return !(host_reads[sc].exists(key) && host_reads[sc][key].size() > 0)
        && partial_pending[sc].exists(key);
  endfunction

  function void dram_read(int sc, dram_key_t key, longint t);
    trace_dram(sc, key, $sformatf("DRAM RD at CK %0d", t));
    if (fill_read(sc, key)) note_event(EVENT_RMW);
    else if (host_reads[sc].exists(key) && host_reads[sc][key].size() > 0) begin
      void'(host_reads[sc][key].pop_front());
      if (host_reads[sc][key].size() == 0) host_reads[sc].delete(key);
    end
  endfunction

  function void dram_write(int sc, dram_key_t key, longint t);
    trace_dram(sc, key, $sformatf("DRAM WR at CK %0d", t));
    if (writes_since_dram[sc].exists(key) && writes_since_dram[sc][key] >= 2)
      note_event(EVENT_MERGE);
    writes_since_dram[sc][key] = 0;
    if (host_write_cycles[sc].exists(key) && host_write_cycles[sc][key].size() > 0)
      void'(host_write_cycles[sc][key].pop_front());
    if (partial_pending[sc].exists(key)) partial_pending[sc].delete(key);
  endfunction

  function void note_event(tb_event_e kind);
    events[kind]++;
    coverage.sample_event(kind);
  endfunction

  function void fence_expected(int sc, longint t_timeout);
    model.set_fence(sc, t_timeout);
  endfunction

  function bit poison_allowed(int sc, dram_key_t key);
    return poison_lines[sc].exists(key);
  endfunction
endclass
