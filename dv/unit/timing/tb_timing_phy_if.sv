// Directed tests of tmc_phy_if: command slots, write placement, read assembly and the timeout
module tb_timing_phy_if;
  import tmc_pkg::*;

  localparam int MAX_ERRORS = 20;

  typedef struct {
    int              ui_time;
    logic [UI_W-1:0] data;
  } ui_t;

  typedef struct {
    tmc_tag_t                    tag;
    logic [NUM_UI-1:0][UI_W-1:0] data;
    int                          deadline;
    bit                          lost;
  } read_t;

  logic                                   clk;
  logic                                   rst_n;
  tmc_cfg_t                               cfg;
  tmc_timing_t                            tim;
  tmc_issue_t   [NUM_SLOTS-1:0]           issue;
  logic                                   wr_burst_valid;
  logic         [  BURST_W-1:0]           wr_burst;
  tmc_phy_cmd_t [NUM_SLOTS-1:0]           phy_cmd;
  logic         [   NUM_UI-1:0][UI_W-1:0] phy_wdata;
  logic         [   NUM_UI-1:0]           phy_wdata_en;
  logic         [   NUM_UI-1:0][UI_W-1:0] phy_rdata;
  logic         [   NUM_UI-1:0]           phy_rdata_valid;
  logic                                   phy_alert;
  logic                                   rd_valid;
  tmc_tag_t                               rd_tag;
  logic         [  BURST_W-1:0]           rd_burst;
  logic                                   rd_fenced;
  logic                                   alert;
  logic                                   fence;
  logic                                   timeout;
  logic                                   rdata_unexpected;

  tmc_phy_if dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_cfg             (cfg),
    .i_tim             (tim),
    .i_issue           (issue),
    .i_wr_burst_valid  (wr_burst_valid),
    .i_wr_burst        (wr_burst),
    .o_phy_cmd         (phy_cmd),
    .o_phy_wdata       (phy_wdata),
    .o_phy_wdata_en    (phy_wdata_en),
    .i_phy_rdata       (phy_rdata),
    .i_phy_rdata_valid (phy_rdata_valid),
    .i_phy_alert       (phy_alert),
    .o_rd_valid        (rd_valid),
    .o_rd_tag          (rd_tag),
    .o_rd_burst        (rd_burst),
    .o_rd_fenced       (rd_fenced),
    .o_alert           (alert),
    .o_fence           (fence),
    .o_timeout         (timeout),
    .o_rdata_unexpected(rdata_unexpected)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string                       test_name;
  int                          num_cycles;
  int unsigned                 seed;

  // Digest of the slots, write bursts, read data and Alert driven into the PHY interface. It is
  // printed at the end, so that the plain and the coverage build can be shown to run the same
  // stimulus.
  int unsigned stimulus_digest = 32'h811c9dc5;

  function automatic void fold(logic [31:0] word);
    stimulus_digest = (stimulus_digest ^ word) * 32'd16777619;
  endfunction
  int                          cycle;
  int                          errors;
  int                          wr_off;
  int                          cwl;
  int                          reset_at;
  int                          timeouts_seen;

  // expectations
  logic        [     UI_W-1:0] wr_expect       [int];
  logic        [  BURST_W-1:0] wr_pending      [int];
  int                          last_wr_ck;
  ui_t                         rd_ui           [$];
  read_t                       reads           [$];
  int                          last_rd_ui;
  int                          last_rd_ck;
  tmc_issue_t  [NUM_SLOTS-1:0] issue_prev;
  logic                        alert_prev;
  int                          timeout_cycle;
  int                          stray_cycle;
  int                          unexpected_seen;
  int                          bursts_done;
  int                          fenced_done;
  int                          wr_bursts;
  int                          next_tag;

  function automatic int unsigned rnd();
    seed = seed ^ (seed << 13);
    seed = seed ^ (seed >> 17);
    seed = seed ^ (seed << 5);
    return seed;
  endfunction

  function automatic int rnd_below(int n);
    return int'(rnd() % n);
  endfunction

  function automatic logic [UI_W-1:0] rnd_ui();
    return {rnd(), rnd()};
  endfunction

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, msg);
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int div16(int v);
    return (v >= 0) ? v / 16 : -((15 - v) / 16);
  endfunction

  function automatic tmc_issue_t make(tmc_cmd_e c, int phase);
    tmc_issue_t i;
    i           = '0;
    i.cmd.valid = 1'b1;
    i.cmd.cmd   = c;
    i.cmd.phase = PHASE_W'(phase);
    i.cmd.rank  = RANK_W'(rnd_below(2));
    i.cmd.bg    = BG_W'(rnd());
    i.cmd.ba    = BA_W'(rnd());
    i.cmd.row   = ROW_W'(rnd());
    i.cmd.col   = COL_W'(rnd());
    i.cmd.mra   = MR_W'(rnd());
    i.cmd.mrd   = MR_W'(rnd());
    i.tag.kind  = tmc_rd_kind_e'(rnd_below(3));
    i.tag.idx   = ROB_IDX_W'(rnd());
    return i;
  endfunction

  // the PHY slot as the contract has it: unused fields zero
  function automatic tmc_phy_cmd_t expected_slot(tmc_issue_t i);
    tmc_phy_cmd_t c;
    c = '0;
    if (!i.cmd.valid) return c;
    c.valid = 1'b1;
    c.phase = i.cmd.phase;
    c.cmd   = i.cmd.cmd;
    c.rank  = i.cmd.rank;
    if (i.cmd.cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PREPB}) begin
      c.bg = i.cmd.bg;
      c.ba = i.cmd.ba;
    end
    if (i.cmd.cmd == CMD_REFSB) c.ba = i.cmd.ba;
    if (i.cmd.cmd == CMD_ACT) c.row = i.cmd.row;
    if (i.cmd.cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) c.col = i.cmd.col;
    if (i.cmd.cmd inside {CMD_MRW, CMD_MRR}) c.mra = i.cmd.mra;
    if (i.cmd.cmd inside {CMD_MRW, CMD_MPC}) c.mrd = i.cmd.mrd;
    return c;
  endfunction

  // a read on the slots and the PHY's answer to it
  function automatic void add_read(tmc_tag_t tag, int t_ck);
    read_t r;
    int    start;
    int    gap;
    int    gap_roll;
    int    lost_roll;
    r.tag = tag;
    r.deadline = div16(2 * (t_ck + int'(tim.cl) + int'(cfg.phy_rd_lat)) + 15) + int'(cfg.rd_window);
    lost_roll = rnd_below(40);
    r.lost = test_name == "phy_timeout" && reads.size() > 0 && lost_roll == 0 && timeout_cycle < 0;
    start = 2 * (t_ck + int'(tim.cl) + int'(cfg.phy_rd_lat));
    if (start <= last_rd_ui) start = last_rd_ui + 1;
    // behind a lost burst the PHY is stuck, and its data only comes after the fence
    if (timeout_cycle >= 0 && start < 16 * (timeout_cycle + 3)) start = 16 * (timeout_cycle + 3);
    for (int k = 0; k < NUM_UI; k++) begin
      ui_t u;
      r.data[k] = rnd_ui();
      gap_roll  = rnd_below(10);
      gap       = rnd_below(3);
      if (gap_roll != 0) gap = 0;
      start     = start + gap;
      u.ui_time = start;
      u.data    = r.data[k];
      start++;
      if (!r.lost) rd_ui.push_back(u);
    end
    if (!r.lost) last_rd_ui = start - 1;
    if (r.lost) timeout_cycle = r.deadline + 1;
    reads.push_back(r);
    last_rd_ck = t_ck;
  endfunction

  // stimulus of one cycle
  task automatic drive();
    tmc_issue_t none;
    int         phase;
    int         t_ck;
    int         col_roll;
    int         auto_roll;
    int         mrr_roll;
    none      = '0;
    issue     = '0;
    phase     = rnd_below(8);
    t_ck      = 8 * (cycle + 1) + phase;
    col_roll  = rnd_below(100);
    auto_roll = rnd_below(2);

    // column slot
    if (test_name == "phy_wr") begin
      if (col_roll < 70 && t_ck >= last_wr_ck + 8 && cycle < num_cycles - 100) begin
        logic [BURST_W-1:0] data;
        issue[0] = make(auto_roll != 0 ? CMD_WR : CMD_WRA, phase);
        for (int k = 0; k < NUM_UI; k++) begin
          data[UI_W*k+:UI_W]                         = rnd_ui();
          wr_expect[2*(t_ck+int'(tim.cwl)+wr_off)+k] = data[UI_W*k+:UI_W];
        end
        wr_pending[cycle+3] = data;
        last_wr_ck          = t_ck;
      end
    end else if (cycle < num_cycles - 200 && !(test_name == "phy_timeout" && fence)) begin
      if (col_roll < 60 && t_ck >= last_rd_ck + 8) begin
        issue[0] = make(auto_roll != 0 ? CMD_RD : CMD_RDA, phase);
        add_read(issue[0].tag, t_ck);
      end
    end

    // row slot: row and maintenance commands, with an MRR now and then
    if (rnd_below(100) < 50) begin
      int         row_phase;
      tmc_cmd_e   kinds     [$];
      tmc_issue_t row;
      kinds = '{
        CMD_ACT,
        CMD_PREPB,
        CMD_PREAB,
        CMD_REFAB,
        CMD_REFSB,
        CMD_RFMAB,
        CMD_MRW,
        CMD_MPC,
        CMD_PDE,
        CMD_PDX,
        CMD_SRE,
        CMD_SRX
      };
      row_phase = (phase + 2 + rnd_below(5)) % 8;
      row = make(kinds[rnd_below(kinds.size())], row_phase);
      if (!issue[0].cmd.valid || (row_phase >= phase + 2)) issue[1] = row;
    end

    // an MRR is a read burst from the row slot
    mrr_roll = rnd_below(100);
    if (test_name != "phy_wr" && !issue[0].cmd.valid && mrr_roll < 5 && t_ck >= last_rd_ck + 8 &&
        cycle < num_cycles - 200 && !fence) begin
      issue[1]          = make(CMD_MRR, phase);
      issue[1].tag.kind = RD_MRR;
      add_read(issue[1].tag, t_ck);
    end

    // alert pin
    phy_alert = rnd_below(4) == 0;
  endtask

  // PHY read data of this cycle
  task automatic drive_rdata();
    phy_rdata       = '0;
    phy_rdata_valid = '0;
    while (rd_ui.size() > 0 && div16(
      rd_ui[0].ui_time
    ) <= cycle) begin
      ui_t u;
      u = rd_ui.pop_front();
      if (div16(u.ui_time) < cycle) begin
        error("read UI scheduled in the past");
        continue;
      end
      phy_rdata[u.ui_time%16]       = u.data;
      phy_rdata_valid[u.ui_time%16] = 1'b1;
    end

    // a stray UI while nothing is outstanding
    if (test_name == "phy_rd" && reads.size() == 0 && rd_ui.size() == 0 && stray_cycle < 0
        && cycle > 50) begin
      phy_rdata_valid[rnd_below(16)] = 1'b1;
      stray_cycle                    = cycle;
    end
  endtask

  task automatic check();
    // slots and alert, one cycle late
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (phy_cmd[s] !== expected_slot(issue_prev[s])) begin
        error($sformatf("slot %0d is %p, expected %p", s, phy_cmd[s], expected_slot(issue_prev[s])
              ));
      end
    end
    if (alert !== alert_prev) error("alert is not the pin of the previous cycle");

    // write data
    for (int u = 0; u < NUM_UI; u++) begin
      int t;
      t = 16 * cycle + u;
      if (wr_expect.exists(t)) begin
        if (!phy_wdata_en[u] || phy_wdata[u] !== wr_expect[t]) begin
          error($sformatf(
                "write UI %0d: en %b data %h, expected %h",
                u,
                phy_wdata_en[u],
                phy_wdata[u],
                wr_expect[t]
                ));
        end
        wr_expect.delete(t);
      end else if (phy_wdata_en[u]) begin
        error($sformatf("write UI %0d enabled with no burst", u));
      end
    end

    // read completions
    if (rd_valid) begin
      read_t r;
      if (reads.size() == 0) begin
        error("read completion with nothing outstanding");
      end else begin
        r = reads.pop_front();
        if (rd_tag !== r.tag) error($sformatf("tag %p, expected %p", rd_tag, r.tag));
        if (timeout_cycle >= 0 && cycle > timeout_cycle) begin
          if (!rd_fenced) error("completion after the timeout is not fenced");
          fenced_done++;
        end else begin
          if (rd_fenced) error("completion fenced before any timeout");
          if (rd_burst !== BURST_W'(r.data)) error("read burst data mismatch");
          if (cycle > r.deadline + 1) error("read completed after its deadline");
          bursts_done++;
        end
      end
    end

    if (timeout !== (cycle == timeout_cycle && timeout_cycle >= 0)) begin
      error($sformatf("timeout is %b, expected at cycle %0d", timeout, timeout_cycle));
    end
    if (timeout) timeouts_seen++;
    if (timeout_cycle >= 0 && cycle >= timeout_cycle && !fence) error("fence not sticky");
    if ((timeout_cycle < 0 || cycle < timeout_cycle) && fence) error("fence without timeout");
    if (rdata_unexpected) begin
      unexpected_seen++;
      if (cycle != stray_cycle + 1) error("unexpected-data pulse in the wrong cycle");
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (test_name inside {"phy_wr", "phy_rd", "phy_timeout"}) begin
      if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 3000;
      if (!$value$plusargs("wr_off=%d", wr_off)) wr_off = 2;
      if (!$value$plusargs("cwl=%d", cwl)) cwl = -1;
      if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (seed == 0) seed = 1;
      cfg             = '0;
      cfg.two_ranks   = 1'b1;
      cfg.phy_wr_off  = TIM_W'(wr_off);
      cfg.phy_rd_lat  = TIM_W'(3 + rnd_below(20));
      cfg.rd_window   = 8'(2 + rnd_below(6));
      tim             = '0;
      tim.cl          = TIM_W'(22 + rnd_below(40));
      tim.cwl         = TIM_W'(22 + rnd_below(40));
      issue           = '0;
      issue_prev      = '0;
      wr_burst_valid  = 1'b0;
      wr_burst        = '0;
      phy_rdata       = '0;
      phy_rdata_valid = '0;
      phy_alert       = 1'b0;
      alert_prev      = 1'b0;
      rst_n           = 1'b0;
      errors          = 0;
      last_wr_ck      = -100;
      last_rd_ck      = -100;
      last_rd_ui      = -1;
      timeout_cycle   = -1;
      stray_cycle     = -1;
      unexpected_seen = 0;
      timeouts_seen   = 0;
      bursts_done     = 0;
      fenced_done     = 0;
      wr_bursts       = 0;
      if (cwl >= 0) tim.cwl = TIM_W'(cwl);
      if (int'(tim.cwl) + wr_off < 24) tim.cwl = TIM_W'(24 - wr_off);
      if (int'(tim.cwl) + wr_off > 80) tim.cwl = TIM_W'(80 - wr_off);
      $display("test %s, CL %0d, CWL %0d, PHY_WR_OFF %0d, PHY_RD_LAT %0d, window %0d", test_name,
               tim.cl, tim.cwl, cfg.phy_wr_off, cfg.phy_rd_lat, cfg.rd_window);

      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      cycle = 0;
      repeat (3) begin
        @(negedge clk);
        cycle++;
      end
      for (int n = 0; n < num_cycles; n++) begin
        // reset in mid-traffic, then an access in the first cycle after it
        if (n == reset_at) begin
          issue           = '0;
          wr_burst_valid  = 1'b0;
          phy_rdata       = '0;
          phy_rdata_valid = '0;
          phy_alert       = 1'b0;
          rst_n           = 1'b0;
          repeat (3) begin
            @(negedge clk);
            cycle++;
            if (phy_cmd[0].valid || phy_cmd[1].valid || phy_wdata_en != '0 || rd_valid || fence
                || timeout || alert) begin
              error("PHY interface not idle in reset");
            end
          end
          wr_expect.delete();
          wr_pending.delete();
          rd_ui.delete();
          reads.delete();
          last_wr_ck    = -100;
          last_rd_ck    = -100;
          last_rd_ui    = -1;
          timeout_cycle = -1;
          rst_n         = 1'b1;
        end
        issue_prev = issue;
        alert_prev = phy_alert;
        check();
        if (errors > MAX_ERRORS) fail("too many mismatches");
        drive();
        drive_rdata();
        wr_burst_valid = wr_pending.exists(cycle);
        wr_burst       = wr_burst_valid ? wr_pending[cycle] : '0;
        if (wr_burst_valid) begin
          wr_pending.delete(cycle);
          wr_bursts++;
        end
        for (int k = 0; k < $bits(issue); k += 32) fold(32'(issue >> k));
        for (int k = 0; k < $bits(phy_rdata); k += 32) fold(32'(phy_rdata >> k));
        for (int k = 0; k < $bits(wr_burst); k += 32) fold(32'(wr_burst >> k));
        fold({phy_rdata_valid, 14'(0), wr_burst_valid, phy_alert});
        @(negedge clk);
        cycle++;
      end

      if (wr_expect.size() > 0 && test_name == "phy_wr") begin
        error($sformatf("%0d write UIs never driven", wr_expect.size()));
      end
      if (test_name != "phy_wr" && reads.size() != 0) error("reads never completed");
      if (test_name == "phy_wr" && wr_bursts < 100) error("too few write bursts");
      if (test_name == "phy_rd" && (bursts_done < 100 || unexpected_seen != 1)) begin
        error($sformatf("%0d bursts, %0d unexpected pulses", bursts_done, unexpected_seen));
      end
      if (test_name == "phy_timeout" && (timeouts_seen == 0 || fenced_done == 0)) begin
        error("no timeout or no fenced completion");
      end
      if (errors != 0) fail($sformatf("%0d mismatches", errors));
      $display("%0d write bursts, %0d read bursts, %0d fenced completions", wr_bursts, bursts_done,
               fenced_done);
      $display("stimulus digest %08h", stimulus_digest);
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
