// Unit testbench of the RAS logger and patrol scrubber
module tb_ras;

  import tmc_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int SEL_LIMIT = 40;

  // line as seen by the walk model
  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    int                     sc;
    longint                 inserted;
    logic                   returned;
    tmc_ecc_status_e        status;
    logic [LINE_W-1:0]      data;
    logic                   raced;
    logic                   written;
    logic                   sched_drop;
  } scrub_line_t;

  typedef struct {
    longint            due;
    tmc_ecc_status_e   status;
    logic [LINE_W-1:0] data;
  } ret_t;

  typedef struct {
    longint                 due;
    int                     sc;
    int                     index;
    logic [LINE_ADDR_W-1:0] line;
  } event_t;

  logic                                                           clk;
  logic                                                           rst_n;
  tmc_cfg_t                                                       cfg;
  tmc_ras_cfg_t                                                   ras_cfg;
  logic            [     NUM_SC-1:0]                              clear;
  logic            [     NUM_SC-1:0]                              ecc_valid;
  tmc_err_rec_t    [     NUM_SC-1:0]                              ecc_rec;
  logic            [     NUM_SC-1:0]                              rd_valid;
  tmc_req_t                                                       rd_req;
  logic            [     NUM_SC-1:0]                              rd_ready;
  logic            [     NUM_SC-1:0]                              ret_valid;
  tmc_ecc_status_e [     NUM_SC-1:0]                              ret_status;
  logic            [     NUM_SC-1:0][LINE_W-1:0]                  ret_data;
  logic            [     NUM_SC-1:0]                              wr_valid;
  tmc_req_t                                                       wr_req;
  logic            [     LINE_W-1:0]                              wr_data;
  logic            [     NUM_SC-1:0]                              wr_ready;
  logic            [     NUM_SC-1:0]                              wr_drop;
  logic            [     NUM_SC-1:0][       1:0]                  event_valid;
  logic            [     NUM_SC-1:0][       1:0][LINE_ADDR_W-1:0] event_line;
  logic                                                           hold;
  logic            [     NUM_SC-1:0]                              sc_fenced;
  tmc_ras_status_t [     NUM_SC-1:0]                              status;

  // environment knobs
  int                                                             rd_ready_pct;
  int                                                             wr_ready_pct;
  int                                                             lat_min;
  int                                                             lat_max;
  int                                                             ce_pct;
  int                                                             ue_pct;
  int                                                             fenced_pct;
  int                                                             race_pct;
  int                                                             drop_pct;
  int                                                             noise_pct;
  int                                                             hold_pct;
  logic                                                           exact_interval;

  // walk model
  logic                                                           walk_on;
  logic                                                           have_line;
  scrub_line_t                                                    current;
  logic            [LINE_ADDR_W-1:0]                              expect_line;
  logic                                                           have_expect;
  longint                                                         last_insert;
  longint                                                         finished_at;
  logic            [     NUM_SC-1:0]                              sched_drop;
  ret_t                                                           ret_queue         [NUM_SC] [$];
  event_t                                                         event_queue       [     $];

  // log model
  logic            [           15:0]                              model_ce          [NUM_SC];
  logic            [           15:0]                              model_ue          [NUM_SC];
  tmc_err_rec_t                                                   model_first       [NUM_SC];
  tmc_err_rec_t                                                   model_last        [NUM_SC];
  logic                                                           model_ce_over     [NUM_SC];
  logic                                                           model_ue_event    [NUM_SC];

  int                                                             errors;
  longint                                                         cycle;
  int                                                             count_reads;
  int                                                             count_writes;
  int                                                             count_raced;
  int                                                             count_sched_drop;
  int                                                             count_skipped_wb;
  int                                                             count_ce_over;
  int                                                             count_records;
  int                                                             count_hold_cycles;
  int                                                             count_hold_wb;
  int                                                             count_race_kind   [     2];
  int                                                             count_clears;
  int                                                             count_clear_hits;
  int                                                             count_clear_sat;
  int                                                             count_clear_over;
  string                                                          test_name;

  tmc_ras dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_cfg             (cfg),
    .i_ras_cfg         (ras_cfg),
    .i_clear           (clear),
    .i_ecc_valid       (ecc_valid),
    .i_ecc_rec         (ecc_rec),
    .o_scrub_rd_valid  (rd_valid),
    .o_scrub_rd        (rd_req),
    .i_scrub_rd_ready  (rd_ready),
    .i_scrub_ret_valid (ret_valid),
    .i_scrub_ret_status(ret_status),
    .i_scrub_ret_data  (ret_data),
    .o_scrub_wr_valid  (wr_valid),
    .o_scrub_wr        (wr_req),
    .o_scrub_wr_data   (wr_data),
    .i_scrub_wr_ready  (wr_ready),
    .i_scrub_wr_drop   (wr_drop),
    .i_wr_event_valid  (event_valid),
    .i_wr_event_line   (event_line),
    .i_hold            (hold),
    .i_fenced          (sc_fenced),
    .o_status          (status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // the scheduler answers its drop together with ready, for a line one of its entries holds
  for (genvar s = 0; s < NUM_SC; s++) begin : g_drop
    assign wr_drop[s] = sched_drop[s] && wr_ready[s] && wr_valid[s];
  end

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic mismatch(string what);
    errors++;
    $display("[%0d] mismatch: %s", cycle, what);
    if (errors >= 10) fail($sformatf("%0d mismatches", errors));
  endtask

  // address map of the specification: one line bit per field bit, XOR parity on sc, bg and ba
  function automatic logic sel_bit(logic [LINE_ADDR_W-1:0] line, logic [LSEL_W-1:0] sel);
    return int'(sel) < LINE_ADDR_W ? line[sel] : 1'b0;
  endfunction

  function automatic void map_line(logic [LINE_ADDR_W-1:0] line, output int sc,
                                   output tmc_daddr_t addr);
    tmc_amap_t m;
    m    = cfg.amap;
    addr = '0;
    sc   = int'(sel_bit(line, m.sc_sel) ^ (^(line & m.sc_xor)));
    for (int i = 0; i < RANK_W; i++) addr.rank[i] = sel_bit(line, m.rank_sel[i]);
    for (int i = 0; i < BG_W; i++)
    addr.bg[i] = sel_bit(line, m.bg_sel[i]) ^ (^(line & m.bg_xor[i]));
    for (int i = 0; i < BA_W; i++)
    addr.ba[i] = sel_bit(line, m.ba_sel[i]) ^ (^(line & m.ba_xor[i]));
    for (int i = 0; i < ROW_W; i++) addr.row[i] = sel_bit(line, m.row_sel[i]);
    for (int i = 0; i < LCOL_W; i++) addr.col[i] = sel_bit(line, m.col_sel[i]);
  endfunction

  // walk order: start to end, wrapping, lines at or past the capacity left out
  function automatic logic in_capacity(logic [LINE_ADDR_W-1:0] line);
    return {1'b0, line} < cfg.capacity_lines;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] successor(logic [LINE_ADDR_W-1:0] line);
    return line == ras_cfg.scrub_end ? ras_cfg.scrub_start : line + 1'b1;
  endfunction

  // Every line from an out-of-range one up to the end of its run is out of range too, so the
  // next candidate is the start of the range, or zero inside a range that wraps through zero.
  function automatic logic [LINE_ADDR_W-1:0] first_in_range(logic [LINE_ADDR_W-1:0] line);
    for (int n = 0; n < 4; n++) begin
      if (in_capacity(line)) return line;
      line = line > ras_cfg.scrub_end ? '0 : ras_cfg.scrub_start;
    end
    return line;
  endfunction

  function automatic tmc_amap_t random_amap(logic hashed);
    tmc_amap_t m;
    m        = '0;
    m.sc_sel = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    for (int i = 0; i < MAX_RANKS / 2; i++) m.rank_sel[i] = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    for (int i = 0; i < BG_W; i++) m.bg_sel[i] = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    for (int i = 0; i < BA_W; i++) m.ba_sel[i] = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    for (int i = 0; i < ROW_W; i++) m.row_sel[i] = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    for (int i = 0; i < LCOL_W; i++) m.col_sel[i] = LSEL_W'($urandom_range(SEL_LIMIT - 1));
    // the low bits pick the subchannel, so both take part in a short walk
    m.sc_sel = LSEL_W'($urandom_range(2));
    if (hashed) begin
      m.sc_xor = LINE_ADDR_W'({$urandom, $urandom});
      for (int i = 0; i < BG_W; i++) m.bg_xor[i] = LINE_ADDR_W'({$urandom, $urandom});
      for (int i = 0; i < BA_W; i++) m.ba_xor[i] = LINE_ADDR_W'({$urandom, $urandom});
    end
    return m;
  endfunction

  // ---------------------------------------------------------------- log model

  function automatic void log_reset();
    for (int s = 0; s < NUM_SC; s++) begin
      model_ce[s]       = '0;
      model_ue[s]       = '0;
      model_first[s]    = '0;
      model_last[s]     = '0;
      model_ce_over[s]  = 1'b0;
      model_ue_event[s] = 1'b0;
    end
  endfunction

  // one cycle of records, applied to the state the status shows in the next cycle
  function automatic void log_step();
    for (int s = 0; s < NUM_SC; s++) begin
      tmc_err_rec_t rec;
      model_ce_over[s]  = 1'b0;
      model_ue_event[s] = 1'b0;
      // a clear goes first, so a record of the same cycle is logged after it
      if (clear[s]) begin
        count_clears++;
        if (ecc_valid[s] && ecc_rec[s].kind inside {ECC_CE, ECC_UE, ECC_POISON}) begin
          count_clear_hits++;
        end
        if (model_ce[s] == 16'hFFFF || model_ue[s] == 16'hFFFF) count_clear_sat++;
        model_ce[s]    = '0;
        model_ue[s]    = '0;
        model_first[s] = '0;
        model_last[s]  = '0;
      end
      if (!ecc_valid[s]) continue;
      rec       = ecc_rec[s];
      rec.valid = 1'b1;
      if (rec.kind == ECC_CE) begin
        if (model_ce[s] != 16'hFFFF) begin
          model_ce[s]++;
          if (ras_cfg.ce_threshold != 0 && model_ce[s] == ras_cfg.ce_threshold) begin
            model_ce_over[s] = 1'b1;
          end
        end
      end else if (rec.kind inside {ECC_UE, ECC_POISON}) begin
        if (model_ue[s] != 16'hFFFF) model_ue[s]++;
        model_ue_event[s] = 1'b1;
      end else begin
        continue;
      end
      if (!model_first[s].valid) model_first[s] = rec;
      model_last[s] = rec;
      if (clear[s] && model_ce_over[s]) count_clear_over++;
    end
  endfunction

  task automatic check_status();
    for (int s = 0; s < NUM_SC; s++) begin
      if (status[s].ce_count !== model_ce[s] || status[s].ue_count !== model_ue[s]) begin
        mismatch($sformatf(
                 "sc %0d counts ce %0d ue %0d expected %0d %0d",
                 s,
                 status[s].ce_count,
                 status[s].ue_count,
                 model_ce[s],
                 model_ue[s]
                 ));
      end
      if (status[s].first !== model_first[s]) begin
        mismatch($sformatf("sc %0d first record %p expected %p", s, status[s].first, model_first[s]
                 ));
      end
      if (status[s].last !== model_last[s]) begin
        mismatch($sformatf("sc %0d last record %p expected %p", s, status[s].last, model_last[s]));
      end
      if (status[s].ce_over !== model_ce_over[s]) begin
        mismatch($sformatf("sc %0d ce_over %b expected %b", s, status[s].ce_over, model_ce_over[s]
                 ));
      end
      if (status[s].ue_event !== model_ue_event[s]) begin
        mismatch($sformatf(
                 "sc %0d ue_event %b expected %b", s, status[s].ue_event, model_ue_event[s]));
      end
      if (status[s].ce_over) count_ce_over++;
    end
  endtask

  function automatic tmc_err_rec_t random_record(logic x8, int kind_roll);
    tmc_err_rec_t rec;
    rec          = '0;
    rec.valid    = $urandom_range(1);
    rec.scrub    = $urandom_range(1);
    rec.addr     = tmc_daddr_t'({$urandom, $urandom});
    rec.codeword = 3'($urandom_range(NUM_CW - 1));
    rec.syndrome = 16'($urandom_range(16'hFFFF, 1));
    if (kind_roll < 50) rec.kind = ECC_CE;
    else if (kind_roll < 70) rec.kind = ECC_UE;
    else if (kind_roll < 80) rec.kind = ECC_POISON;
    else if (kind_roll < 90) rec.kind = ECC_OK;
    else rec.kind = ECC_FENCED;
    // a CE names a device of the mode, an uncorrectable codeword may name none
    if (rec.kind == ECC_CE || $urandom_range(1)) begin
      rec.device = 4'(x8 ? $urandom_range(4) : $urandom_range(9));
    end else begin
      rec.device = 4'hF;
    end
    return rec;
  endfunction

  // ---------------------------------------------------------------- walk model

  function automatic void walk_reset();
    walk_on     = 1'b0;
    have_line   = 1'b0;
    have_expect = 1'b0;
    last_insert = -1;
    finished_at = -1;
    for (int s = 0; s < NUM_SC; s++) ret_queue[s].delete();
    event_queue.delete();
  endfunction

  task automatic finish_line();
    if (current.returned && current.status == ECC_CE && !current.written && !current.raced) begin
      mismatch($sformatf("line %h: correctable and untouched, but no write-back", current.line));
    end
    if (current.status == ECC_CE && !current.written) count_skipped_wb++;
    have_line   = 1'b0;
    finished_at = cycle;
  endtask

  // handshakes seen at this clock edge
  task automatic walk_step();
    int         sc;
    tmc_daddr_t addr;
    logic       read_taken;

    if (hold && (rd_valid != '0 || wr_valid != '0)) mismatch("scrub request offered in hold");
    if (hold) count_hold_cycles++;
    if (hold && have_line && current.returned && current.status == ECC_CE) count_hold_wb++;
    if ((rd_valid & (rd_valid - 1'b1)) != '0) mismatch("scrub read offered on both subchannels");
    if (rd_valid != '0 && !ras_cfg.scrub_en) mismatch("scrub read offered while disabled");
    // a correctable line that met a host write ends without a write-back
    if (rd_valid != '0 && have_line && current.returned && current.status == ECC_CE &&
        current.raced) begin
      finish_line();
    end
    if (rd_valid != '0 && have_line) mismatch("second scrub line while one is outstanding");

    // write-back
    if (wr_valid != '0) begin
      if (!have_line || !current.returned || current.status != ECC_CE || current.written) begin
        mismatch("write-back offered with no correctable line");
      end else begin
        if (current.raced)
          mismatch($sformatf("line %h: write-back offered after a host write", current.line));
        if (wr_valid != NUM_SC'(1 << current.sc)) mismatch("write-back on the wrong subchannel");
        if (wr_req.line !== current.line) mismatch("write-back line");
        map_line(current.line, sc, addr);
        if (wr_req.addr !== addr) mismatch("write-back DRAM address");
        if (wr_req.wq_hit !== 1'b0) mismatch("write-back claims a write-queue hit");
        if (wr_data !== current.data) mismatch("write-back data is not the corrected line");
        if ((wr_valid & wr_ready) != '0) begin
          current.written = 1'b1;
          if (sched_drop[current.sc]) count_sched_drop++;
          else count_writes++;
          finish_line();
        end
      end
    end

    // read insert
    read_taken = (rd_valid & rd_ready) != '0;
    if (rd_valid != '0) begin
      map_line(rd_req.line, sc, addr);
      if (!have_expect) mismatch("scrub read before the walk started");
      else if (rd_req.line !== expect_line) begin
        mismatch($sformatf("scrub read of line %h, expected %h", rd_req.line, expect_line));
      end
      if (rd_valid != NUM_SC'(1 << sc)) begin
        mismatch($sformatf("line %h offered on %b, maps to %0d", rd_req.line, rd_valid, sc));
      end
      if (rd_req.addr !== addr) begin
        mismatch($sformatf("line %h DRAM address %p expected %p", rd_req.line, rd_req.addr, addr));
      end
      if (!in_capacity(rd_req.line)) mismatch("scrub read past the capacity");
      if (last_insert >= 0 && cycle - last_insert < longint'(ras_cfg.scrub_interval)) begin
        mismatch(
          $sformatf(
          "scrub reads %0d cycles apart, interval %0d", cycle - last_insert, ras_cfg.scrub_interval
          ));
      end
    end
    if (read_taken) begin
      if (exact_interval && last_insert >= 0 && rd_ready == '1 &&
          cycle - last_insert != longint'(ras_cfg.scrub_interval)) begin
        mismatch($sformatf(
                 "scrub reads %0d cycles apart, interval %0d with nothing in the way",
                 cycle - last_insert,
                 ras_cfg.scrub_interval
                 ));
      end
      map_line(rd_req.line, sc, addr);
      current.returned   = 1'b0;
      current.status     = ECC_OK;
      current.data       = '0;
      current.raced      = 1'b0;
      current.written    = 1'b0;
      current.line       = rd_req.line;
      current.sc         = sc;
      current.inserted   = cycle;
      current.sched_drop = $urandom_range(99) < drop_pct;
      have_line          = 1'b1;
      last_insert        = cycle;
      expect_line        = first_in_range(successor(rd_req.line));
      count_reads++;
      queue_return(sc, rd_req.line);
    end

    // host writes to the outstanding line, from its insert cycle on
    if (have_line) begin
      for (int s = 0; s < NUM_SC; s++) begin
        for (int e = 0; e < 2; e++) begin
          if (event_valid[s][e] && s == current.sc && event_line[s][e] == current.line) begin
            if (!current.raced) count_raced++;
            count_race_kind[e]++;
            current.raced = 1'b1;
          end
        end
      end
    end

    // the scrub return ends the line unless it is correctable
    for (int s = 0; s < NUM_SC; s++) begin
      if (!ret_valid[s]) continue;
      if (!have_line || current.returned || s != current.sc) begin
        mismatch("return with no scrub read outstanding");
        continue;
      end
      current.returned = 1'b1;
      current.status   = ret_status[s];
      current.data     = ret_data[s];
      if (current.status != ECC_CE) finish_line();
    end
  endtask

  // ---------------------------------------------------------------- environment

  function automatic tmc_ecc_status_e random_status();
    int roll;
    roll = $urandom_range(99);
    if (roll < ce_pct) return ECC_CE;
    roll -= ce_pct;
    if (roll < ue_pct) return $urandom_range(1) ? ECC_UE : ECC_POISON;
    roll -= ue_pct;
    if (roll < fenced_pct) return ECC_FENCED;
    return ECC_OK;
  endfunction

  function automatic void queue_return(int sc, logic [LINE_ADDR_W-1:0] line);
    ret_t   r;
    event_t ev;
    r.due    = cycle + longint'($urandom_range(lat_max, lat_min));
    r.status = random_status();
    r.data   = {16{$urandom}};
    ret_queue[sc].push_back(r);
    sched_drop[sc] = current.sched_drop;

    // a host write to the line somewhere between the insert and a little after the return
    if ($urandom_range(99) < race_pct) begin
      ev.due   = cycle + 1 + longint'($urandom_range(r.due - cycle + 6));
      ev.sc    = sc;
      ev.index = $urandom_range(1);
      ev.line  = line;
      event_queue.push_back(ev);
    end
  endfunction

  // inputs for the coming cycle
  task automatic drive();
    for (int s = 0; s < NUM_SC; s++) begin
      rd_ready[s]   = $urandom_range(99) < rd_ready_pct;
      wr_ready[s]   = $urandom_range(99) < wr_ready_pct;
      ret_valid[s]  = 1'b0;
      ret_status[s] = tmc_ecc_status_e'($urandom_range(4));
      ret_data[s]   = {16{$urandom}};
      if (ret_queue[s].size() != 0 && ret_queue[s][0].due <= cycle) begin
        ret_t r;
        r             = ret_queue[s].pop_front();
        ret_valid[s]  = 1'b1;
        ret_status[s] = r.status;
        ret_data[s]   = r.data;
      end
      for (int e = 0; e < 2; e++) begin
        event_valid[s][e] = $urandom_range(99) < noise_pct;
        event_line[s][e]  = LINE_ADDR_W'({$urandom, $urandom});
        // a noise event never hits the line being scrubbed
        if (have_line && event_line[s][e] == current.line) event_line[s][e] ^= 1'b1;
      end
    end
    for (int i = 0; i < event_queue.size(); i++) begin
      if (event_queue[i].due == cycle) begin
        event_valid[event_queue[i].sc][event_queue[i].index] = 1'b1;
        event_line[event_queue[i].sc][event_queue[i].index]  = event_queue[i].line;
      end
    end
    event_queue = event_queue.find with (item.due > cycle);

    // a host write to the next line before or in the cycle its scrub read goes in
    if (have_expect && !have_line && $urandom_range(199) < race_pct) begin
      int         sc;
      tmc_daddr_t addr;
      int         index;
      map_line(expect_line, sc, addr);
      index                  = $urandom_range(1);
      event_valid[sc][index] = 1'b1;
      event_line[sc][index]  = expect_line;
    end
    if (hold_pct != 0 && $urandom_range(99) < 5) hold = $urandom_range(99) < hold_pct;
  endtask

  // ---------------------------------------------------------------- clocking

  logic check_en;
  logic log_en;
  logic reset_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    if (!rst_n) begin
      // the first reset edge clears the state behind the requests
      if (reset_seen && (rd_valid != '0 || wr_valid != '0))
        mismatch("scrub request offered in reset");
      reset_seen <= 1'b1;
    end else begin
      reset_seen <= 1'b0;
      if (log_en) begin
        check_status();
        log_step();
        count_records += $countones(ecc_valid);
      end
      if (check_en) walk_step();
    end
  end

  task automatic idle_inputs();
    clear       = '0;
    ecc_valid   = '0;
    ecc_rec     = '0;
    rd_ready    = '0;
    wr_ready    = '0;
    ret_valid   = '0;
    ret_status  = '{default: ECC_OK};
    ret_data    = '0;
    event_valid = '0;
    event_line  = '0;
    sc_fenced   = '0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    walk_reset();
    log_reset();
    rst_n = 1'b1;
  endtask

  task automatic enable_walk();
    walk_on     = 1'b1;
    have_expect = 1'b1;
    expect_line = first_in_range(ras_cfg.scrub_start);
  endtask

  // runs the environment for a number of cycles
  task automatic run_cycles(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
    end
  endtask

  // drains the outstanding line with the environment ready and no new reads allowed
  task automatic settle();
    int knobs[6];
    knobs        = '{rd_ready_pct, wr_ready_pct, noise_pct, hold_pct, race_pct, fenced_pct};
    rd_ready_pct = 0;
    wr_ready_pct = 100;
    noise_pct    = 0;
    hold_pct     = 0;
    hold         = 1'b0;
    race_pct     = 0;
    run_cycles(lat_max + 20);
    if (have_line) fail($sformatf("line %h never finished", current.line));
    {rd_ready_pct, wr_ready_pct, noise_pct, hold_pct, race_pct, fenced_pct} = {
      knobs[0], knobs[1], knobs[2], knobs[3], knobs[4], knobs[5]
    };
  endtask

  // ---------------------------------------------------------------- tests

  task automatic set_range(logic [LINE_ADDR_W-1:0] start, logic [LINE_ADDR_W-1:0] last,
                           logic [LINE_ADDR_W:0] capacity);
    ras_cfg.scrub_start = start;
    ras_cfg.scrub_end   = last;
    cfg.capacity_lines  = capacity;
  endtask

  task automatic test_log(logic x8, int cycles, int record_pct);
    log_en               = 1'b1;
    ras_cfg.ce_threshold = 16'($urandom_range(40, 1));
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_SC; s++) begin
        ecc_valid[s] = $urandom_range(99) < record_pct;
        ecc_rec[s]   = random_record(x8, $urandom_range(99));
      end
      // a new threshold now and then, below and above the counts
      if (n % 1000 == 999) ras_cfg.ce_threshold = 16'($urandom_range(int'(model_ce[0]) + 50));
      if (n == cycles / 2) ras_cfg.ce_threshold = '0;
    end
    @(negedge clk);
    ecc_valid = '0;
    @(negedge clk);
  endtask

  task automatic test_saturate();
    log_en               = 1'b1;
    ras_cfg.ce_threshold = 16'hFFFF;
    for (int n = 0; n < 70000; n++) begin
      @(negedge clk);
      ecc_valid[0]    = 1'b1;
      ecc_rec[0]      = random_record(1'b0, 0);
      ecc_valid[1]    = 1'b1;
      ecc_rec[1]      = random_record(1'b1, 60);
      ecc_rec[1].kind = n % 3 == 0 ? ECC_POISON : ECC_UE;
    end
    @(negedge clk);
    ecc_valid = '0;
    @(negedge clk);
    @(negedge clk);
    if (status[0].ce_count !== 16'hFFFF || status[1].ue_count !== 16'hFFFF) begin
      mismatch("counters did not saturate");
    end
    if (count_ce_over != 1) mismatch($sformatf("ce_over fired %0d times", count_ce_over));
  endtask

  // Clears at random, with records in the same cycle and on saturated counts, and the CE
  // threshold counting from each clear
  task automatic test_clear(int cycles);
    log_en = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      int phase = n % 20000;
      @(negedge clk);
      ras_cfg.ce_threshold = phase < 10000 ? 16'd3 : 16'($urandom_range(6));
      for (int s = 0; s < NUM_SC; s++) begin
        ecc_valid[s] = $urandom_range(99) < 40;
        ecc_rec[s]   = random_record(s == 1, $urandom_range(99));
        clear[s]     = $urandom_range(99) < 3;
      end
      // a clear with a CE in the same cycle, with a threshold of one
      if (n % 97 == 0) begin
        ras_cfg.ce_threshold = 16'd1;
        ecc_valid[0]         = 1'b1;
        ecc_rec[0].kind      = ECC_CE;
        clear[0]             = 1'b1;
      end
    end

    // saturate both counts of subchannel 0, then clear them
    @(negedge clk);
    clear                = '0;
    ras_cfg.ce_threshold = 16'd2;
    for (int n = 0; n < 2 * 65536 + 8; n++) begin
      @(negedge clk);
      ecc_valid[0]    = 1'b1;
      ecc_rec[0]      = random_record(1'b0, 0);
      ecc_rec[0].kind = n % 2 == 0 ? ECC_CE : ECC_UE;
      ecc_valid[1]    = 1'b0;
    end
    @(negedge clk);
    ecc_valid = '0;
    @(negedge clk);
    if (status[0].ce_count !== 16'hFFFF || status[0].ue_count !== 16'hFFFF) begin
      mismatch("counts did not saturate");
    end
    begin
      int ce_over_seen = count_ce_over;
      clear[0] = 1'b1;
      @(negedge clk);
      clear[0] = 1'b0;
      @(negedge clk);
      if (status[0].ce_count !== '0 || status[0].ue_count !== '0 || status[0].first.valid
          || status[0].last.valid) begin
        mismatch("saturated log not cleared");
      end
      for (int n = 0; n < 2; n++) begin
        ecc_valid[0]    = 1'b1;
        ecc_rec[0]      = random_record(1'b0, 0);
        ecc_rec[0].kind = ECC_CE;
        @(negedge clk);
      end
      ecc_valid[0] = 1'b0;
      @(negedge clk);
      if (status[0].ce_count !== 16'd2) mismatch("count after the clear of a saturated count");
      if (count_ce_over != ce_over_seen + 1) mismatch("CE threshold did not count from the clear");
    end

    $display("clears %0d, with a record %0d, with ce_over %0d, on a saturated count %0d",
             count_clears, count_clear_hits, count_clear_over, count_clear_sat);
    if (count_clear_hits == 0 || count_clear_over == 0 || count_clear_sat == 0
        || count_clears < 100) begin
      fail("too few clears of each kind");
    end
  endtask

  task automatic test_walk(int cycles);
    check_en         = 1'b1;
    ras_cfg.scrub_en = 1'b1;
    enable_walk();
    run_cycles(cycles);
    settle();
  endtask

  // reset at random points of the walk, a record and a walk start right after each
  task automatic test_reset(int rounds);
    check_en         = 1'b1;
    log_en           = 1'b1;
    ras_cfg.scrub_en = 1'b1;
    enable_walk();
    for (int r = 0; r < rounds; r++) begin
      int busy;
      busy = $urandom_range(300, 5);
      for (int n = 0; n < busy; n++) begin
        @(negedge clk);
        drive();
        for (int s = 0; s < NUM_SC; s++) begin
          ecc_valid[s] = $urandom_range(99) < 20;
          ecc_rec[s]   = random_record(s == 1, $urandom_range(79));
        end
      end
      apply_reset($urandom_range(3, 1));
      enable_walk();
      // first cycle after reset: one record on each subchannel
      ecc_valid  = '1;
      ecc_rec[0] = random_record(1'b0, 0);
      ecc_rec[1] = random_record(1'b1, 60);
      @(negedge clk);
      ecc_valid = '0;
      drive();
      run_cycles($urandom_range(200, 50));
      if (count_reads == 0) fail("no scrub read after reset");
    end
    settle();
  endtask

  // the enable drops mid-walk and comes back: the walk restarts at scrub_start
  task automatic test_toggle(int rounds);
    check_en = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      ras_cfg.scrub_en = 1'b1;
      enable_walk();
      run_cycles($urandom_range(400, 20));
      @(negedge clk);
      ras_cfg.scrub_en = 1'b0;
      drive();
      settle();
      run_cycles($urandom_range(5, 1));
    end
  endtask

  // A fence on a subchannel whose scrub read is outstanding: the read never returns, and the
  // walk must carry on over the other subchannel without offering the fenced one a read.
  task automatic test_fence(int cycles);
    int   sc_reads    [NUM_SC];
    int   fence_sc;
    int   after_fence;
    int   pending_due;
    logic pending;
    logic fence_on;
    sc_reads         = '{0, 0};
    after_fence      = 0;
    pending          = 1'b0;
    pending_due      = 0;
    fence_on         = 1'b0;
    fence_sc         = -1;
    ras_cfg.scrub_en = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      rd_ready  = '1;
      wr_ready  = '1;
      ret_valid = '0;
      for (int s = 0; s < NUM_SC; s++) begin
        if (rd_valid[s] && sc_fenced[s]) fail("scrub read offered to a fenced subchannel");
      end
      if (pending && n >= pending_due) begin
        ret_valid[fence_sc]  = 1'b1;
        ret_status[fence_sc] = ECC_OK;
        pending              = 1'b0;
      end
      if (rd_valid != '0) begin
        int s;
        s = rd_valid[1] ? 1 : 0;
        sc_reads[s]++;
        if (fence_on) after_fence++;
        // fence the subchannel of the third read while it is outstanding
        if (!fence_on && sc_reads[0] + sc_reads[1] == 3) begin
          fence_on     = 1'b1;
          sc_fenced[s] = 1'b1;
        end else begin
          pending     = 1'b1;
          pending_due = n + 10;
          fence_sc    = s;
        end
      end
    end
    if (!fence_on) fail("no scrub read reached the fence point");
    if (after_fence < 3) fail("the walk stopped at the fenced subchannel");
    $display("fence test: %0d reads after the fence", after_fence);
  endtask

  initial begin
    int seed;
    int cycles;
    int interval;
    errors            = 0;
    cycle             = 0;
    count_reads       = 0;
    count_writes      = 0;
    count_raced       = 0;
    count_sched_drop  = 0;
    count_skipped_wb  = 0;
    count_ce_over     = 0;
    count_records     = 0;
    count_hold_cycles = 0;
    count_hold_wb     = 0;
    count_race_kind   = '{0, 0};
    count_clears      = 0;
    count_clear_hits  = 0;
    count_clear_sat   = 0;
    count_clear_over  = 0;
    check_en          = 1'b0;
    reset_seen        = 1'b0;
    log_en            = 1'b0;
    sched_drop        = '0;
    hold              = 1'b0;
    rst_n             = 1'b0;
    idle_inputs();
    walk_reset();
    log_reset();

    if (!$value$plusargs("test=%s", test_name)) test_name = "walk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("rd_ready=%d", rd_ready_pct)) rd_ready_pct = 70;
    if (!$value$plusargs("wr_ready=%d", wr_ready_pct)) wr_ready_pct = 60;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 12;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("ce=%d", ce_pct)) ce_pct = 30;
    if (!$value$plusargs("ue=%d", ue_pct)) ue_pct = 10;
    if (!$value$plusargs("fenced=%d", fenced_pct)) fenced_pct = 0;
    if (!$value$plusargs("race=%d", race_pct)) race_pct = 0;
    if (!$value$plusargs("drop=%d", drop_pct)) drop_pct = 0;
    if (!$value$plusargs("noise=%d", noise_pct)) noise_pct = 10;
    if (!$value$plusargs("hold=%d", hold_pct)) hold_pct = 0;
    exact_interval = $test$plusargs("exact");
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    cfg      = '0;
    cfg.amap = random_amap($test$plusargs("hashed"));
    ras_cfg  = '0;
    if (!$value$plusargs("interval=%d", interval)) interval = $urandom_range(30);
    ras_cfg.scrub_interval = 24'(interval);
    set_range(34'h100, 34'h13F, 35'h1_0000);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "log_x4":   test_log(1'b0, cycles, 40);
      "log_x8":   test_log(1'b1, cycles, 40);
      "saturate": test_saturate();
      "clear":    test_clear(cycles);
      "walk":     test_walk(cycles);
      "interval": begin
        // reads go out exactly scrub_interval apart when nothing holds them up
        rd_ready_pct = 100;
        wr_ready_pct = 100;
        lat_max      = ras_cfg.scrub_interval - 4;
        lat_min      = 8;
        test_walk(cycles);
      end
      "wrap_capacity": begin
        // the capacity cuts the range: 0x1F0 to 0x1FF, then back to 0x1F0
        set_range(34'h1F0, 34'h20F, 35'h200);
        test_walk(cycles);
      end
      "wrap_zero": begin
        // the range wraps through zero past a small capacity: 0 to 0x1F, then 0 again
        set_range(34'h3_FFFF_FFF0, 34'h1F, 35'h40);
        test_walk(cycles);
      end
      "wrap_top": begin
        // a range ending at the top of the line space wraps to its start
        set_range(34'h3_FFFF_FFF8, 34'h3_FFFF_FFFF, 35'h4_0000_0000);
        test_walk(cycles);
      end
      "reset":    test_reset(cycles);
      "toggle":   test_toggle(cycles);
      "fence":    test_fence(cycles);
      default:    fail({"unknown test ", test_name});
    endcase

    $display(
      "reads %0d write-backs %0d scheduler drops %0d raced lines %0d CE lines not written %0d",
      count_reads, count_writes, count_sched_drop, count_raced, count_skipped_wb);
    $display("records %0d ce_over %0d hold cycles %0d (%0d with a write-back waiting)",
             count_records, count_ce_over, count_hold_cycles, count_hold_wb);
    $display("host write events on scrub lines: %0d inserts, %0d issues", count_race_kind[0],
             count_race_kind[1]);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (check_en && count_reads == 0) fail("no scrub read was made");
    if (check_en && ce_pct != 0 && count_writes + count_sched_drop == 0)
      fail("no write-back was made");
    if (race_pct != 0 && (count_race_kind[0] == 0 || count_race_kind[1] == 0)) begin
      fail("host inserts and host WR issues did not both meet a scrub line");
    end
    if (hold_pct != 0 && ce_pct != 0 && count_hold_wb == 0) fail("hold never met a write-back");
    if (drop_pct != 0 && count_sched_drop == 0) fail("the scheduler dropped no write-back");
    if (hold_pct != 0 && count_hold_cycles == 0) fail("hold was never raised");
    if (log_en && count_records == 0) fail("no error record was logged");
    $display("TEST PASSED");
    $finish;
  end

endmodule
