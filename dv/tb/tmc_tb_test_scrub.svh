// Top-level tests of the patrol scrubber beside throttled host traffic
class tmc_tb_scrub_test extends tmc_tb_abo_test;

  localparam longint SCRUB_FIRST = 64'h1800;
  localparam longint SCRUB_LAST = 64'h183F;

  tmc_tb_axi_txn host_writes      [$];
  longint        write_queue_most [NUM_SC];

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "scrub_throttle":           test_scrub_throttle(0);
      "scrub_throttle_writeback": test_scrub_throttle(1);
      default:                    super.dispatch(test, known);
    endcase
  endtask

  // a line of bank 0, 1 or 2 in a random row
  function longint host_line();
    longint line;
    do line = random_line(); while (env.cfg.decode(line).addr.ba == 3);
    return line;
  endfunction

  // full-line reads and writes from every port while busy is set
  task keep_host_traffic(int write_percent);
    while (busy) begin
      foreach (env.masters[p])
      if (env.masters[p].pending() < 48)
        for (int i = 0; i < 8; i++) begin
          tmc_tb_axi_txn txn = make($urandom_range(0, 99) < write_percent, p, host_line() << 6,
                                    1, 5, AXI_BURST_INCR);
          if (txn.is_write) host_writes.push_back(txn);
          send(p, txn);
        end
      wait_cycles(8);
    end
  endtask

  // Host writes answered with B and not yet on the slots, the most on each subchannel while
  // busy is set. A write is answered once its line is in the write queue, and random lines
  // seldom meet, so this is the number of host entries in the write queue.
  task watch_write_queue();
    int issued[NUM_SC];
    int seen  [NUM_SC];
    foreach (issued[sc]) begin
      issued[sc]           = 0;
      seen[sc]             = env.phys[sc].command_log.size();
      write_queue_most[sc] = 0;
    end
    while (busy) begin
      longint answered[NUM_SC];
      wait_cycles(8);
      foreach (answered[sc]) answered[sc] = 0;
      foreach (host_writes[i])
        if (host_writes[i].t_done >= 0) answered[env.cfg.decode(host_writes[i].addr >> 6).sc]++;
      foreach (env.phys[sc]) begin
        for (; seen[sc] < env.phys[sc].command_log.size(); seen[sc]++) begin
          tmc_phy_cmd_t cmd = env.phys[sc].command_log[seen[sc]];
          if (cmd.cmd inside {CMD_WR, CMD_WRA} && cmd.ba != 3) issued[sc]++;
        end
        if (answered[sc] - issued[sc] > write_queue_most[sc])
          write_queue_most[sc] = answered[sc] - issued[sc];
      end
    end
  endtask

  // A correctable error on every scrubbed line that the DRAM holds clean, checked every 50
  // cycles. A line comes back clean only through its write-back, and the scrubber reads it
  // again a full pass later, so every scrub read finds the line damaged.
  task keep_damaged(longint lines[$]);
    int seed = 0;
    while (busy) begin
      foreach (lines[i]) begin
        dram_loc_t loc = env.cfg.decode(lines[i]);
        dram_key_t key = tmc_tb_config::key_of(loc.addr);
        int        device;
        if (env.phys[loc.sc].holds(key) &&
            env.ecc.classify(env.phys[loc.sc].stored(key), env.cfg.dev_x8, device) ==
            ECC_RESULT_CLEAN)
          damage(lines[i], 0, seed++);
      end
      wait_cycles(50);
    end
  endtask

  // Least lines the scrubber finishes per subchannel in a throttled interval whose REFab and
  // RFMab took busy cycles. Lines alternate between the subchannels and are handled one at a
  // time. A line takes SCRUB_INTERVAL plus its read: an ACT after a precharge, the programmed
  // latency, the controller's 10 cycles of the latency target and 16 cycles for a write batch
  // to give way. A write-back adds the same without the programmed latency. Host requests may
  // be inserted ahead for up to 64 cycles, and the lines in progress at the interval's ends
  // are not counted.
  function int scrub_bound(longint busy_cycles, bit write_back);
    tmc_timing_t tim = env.cfg.tim;
    longint      open_row = (longint'(tim.t_rp) + tim.t_rcd + 7) / 8;
    longint      read = open_row + env.cfg.programmed_latency() + 10 + 16;
    longint      line = longint'(env.cfg.ras_cfg.scrub_interval) + read;
    longint      usable = longint'(env.cfg.prac_cfg.thr_interval) - 64 - busy_cycles;
    longint      lines;
    if (write_back) line += open_row + 10 + 16;
    lines = usable / line - 2;
    return lines > 0 ? int'(lines / 2) : 0;
  endfunction

  // Cycles a REFab or RFMab takes from its rank, its precharge included
  function longint busy_of(tmc_cmd_e kind);
    longint busy = kind == CMD_REFAB ? env.cfg.tim.t_rfc : env.cfg.tim.t_rfm;
    return (longint'(env.cfg.tim.t_rp) + busy + 7) / 8 + 8;
  endfunction

  // THR_INTERVAL 2000, THR_ALERTS 0 and THR_BUDGET 0, with an Alert edge on both subchannels
  // 100 cycles into each of the first five intervals, so intervals 1 to 5 are throttled. The
  // scrubber walks lines 0x1800 to 0x183F, which are row 0 of bank 3 in every bank group of
  // both subchannels, every 20 cycles, while every port sends full-line reads and writes to
  // random rows of banks 0 to 2. Host requests that need an ACT stay queued in a throttled
  // interval, and the scrubber must still finish its lines there. The write-back variant puts a
  // correctable error on every line before the scrubber reads it, and sends more writes.
  task test_scrub_throttle(bit write_back);
    tmc_tb_config cfg = env.cfg;
    int           intervals = 5;
    longint       interval = 2000;
    longint       origin;
    longint       lines      [$];
    int           reads      [NUM_SC][];
    int           write_backs[NUM_SC][];
    int           scrub_acts [NUM_SC][];
    int           host_acts  [NUM_SC][];
    longint       busy_cycles[];
    int           least = -1;
    bit    [31:0] status;
    cfg.random_alert             = 0;
    cfg.alert_threshold          = 0;
    cfg.age_cap                  = 65535;
    prac_word(32'h0_0100);
    cfg.prac_cfg.thr_interval    = 20'(interval);
    cfg.prac_cfg.thr_alerts      = 8'd0;
    cfg.prac_cfg.thr_budget      = 12'd0;
    cfg.ras_cfg.scrub_start      = LINE_ADDR_W'(SCRUB_FIRST);
    cfg.ras_cfg.scrub_end        = LINE_ADDR_W'(SCRUB_LAST);
    cfg.ras_cfg.scrub_interval   = 24'd20;
    for (longint line = SCRUB_FIRST; line <= SCRUB_LAST; line++) begin
      dram_loc_t loc = cfg.decode(line);
      if (loc.addr.ba != 3 || loc.addr.row != 0 || loc.addr.rank != 0)
        tmc_tb_log::fail($sformatf("scrubbed line %0h maps to bank %0d row %0h", line,
                                   loc.addr.ba, loc.addr.row));
      lines.push_back(line);
    end
    wait_reset_release();
    program_registers();
    backpressure(100, 100);

    // scrubbed lines written, and damaged for the write-back variant
    foreach (lines[i]) send(i % NUM_PORTS, make(1, i % NUM_PORTS, lines[i] << 6, 1, 5,
                                                 AXI_BURST_INCR));
    wait_idle();
    foreach (lines[i]) begin
      dram_loc_t loc = cfg.decode(lines[i]);
      longint    start = env.cycle;
      while (!env.phys[loc.sc].holds(tmc_tb_config::key_of(loc.addr))) begin
        @(env.tick);
        if (env.cycle - start > 20000)
          tmc_tb_log::fail($sformatf("line %0h never written", lines[i]));
      end
    end
    foreach (env.phys[sc]) env.phys[sc].command_log_on = 1;
    busy = 1;
    if (write_back)
      fork
        keep_damaged(lines);
      join_none
    wait_cycles(100);

    // scrubber, throttling and traffic
    cfg.ras_cfg.scrub_en = 1;
    write_ras();
    prac_word(32'h0_0108);
    write_prac_ctrl();
    origin = prac_written + 2;
    tmc_tb_log::info($sformatf("PRAC_CTRL 00108 written in cycle %0d, intervals from cycle %0d",
                               prac_written, origin));
    fork
      keep_host_traffic(write_back ? 50 : 33);
      watch_write_queue();
    join_none
    for (int k = 0; k < intervals; k++) begin
      wait_until(origin + k * interval + 98);
      foreach (env.phys[sc]) alert_edge(sc);
      wait_cycles(1);
      foreach (env.phys[sc])
        tmc_tb_log::info($sformatf("interval %0d from cycle %0d: Alert edge of subchannel %0d in cycle %0d",
                                   k, origin + k * interval, sc,
                                   env.phys[sc].pending_reference[env.phys[sc].pending_reference.size()-1] - 2));
      if (k == 0) continue;
      wait_until(origin + k * interval + 1000);
      apb_read(PRAC_STATUS_OFFSET, status);
      if (status[PRAC_STATUS_THROTTLED_LSB+:2] != 2'b11)
        tmc_tb_log::fail($sformatf("PRAC_STATUS reads %08h in the middle of interval %0d", status,
                                   k));
    end
    wait_until(origin + intervals * interval);
    foreach (env.phys[sc]) env.phys[sc].command_log_on = 0;
    busy = 0;
    cfg.ras_cfg.scrub_en = 0;
    write_ras();

    // scrub reads, write-backs and ACTs per interval, and refresh time
    busy_cycles = new[intervals];
    foreach (reads[sc]) begin
      reads[sc]       = new[intervals];
      write_backs[sc] = new[intervals];
      scrub_acts[sc]  = new[intervals];
      host_acts[sc]   = new[intervals];
    end
    foreach (env.phys[sc])
    foreach (env.phys[sc].command_log[i]) begin
      tmc_phy_cmd_t cmd = env.phys[sc].command_log[i];
      longint       offset = env.phys[sc].command_log_ck[i] / 8 - origin;
      int           k = int'(offset / interval);
      if (offset < 0 || k >= intervals) continue;
      case (cmd.cmd)
        CMD_RD, CMD_RDA: if (cmd.ba == 3) reads[sc][k]++;
        CMD_WR, CMD_WRA: if (cmd.ba == 3) write_backs[sc][k]++;
        CMD_ACT:
        if (cmd.ba == 3) scrub_acts[sc][k]++;
        else host_acts[sc][k]++;
        CMD_REFAB, CMD_RFMAB: busy_cycles[k] += busy_of(cmd.cmd);
        default: ;
      endcase
    end

    for (int k = 0; k < intervals; k++)
      foreach (reads[sc])
        tmc_tb_log::info($sformatf(
                         "interval %0d subchannel %0d: %0d scrub reads (at least %0d), %0d write-backs, %0d scrub ACTs, %0d host ACTs, %0d refresh cycles",
                         k, sc, reads[sc][k], k > 0 ? scrub_bound(busy_cycles[k], write_back) : 0,
                         write_backs[sc][k], scrub_acts[sc][k], host_acts[sc][k], busy_cycles[k]));
    for (int k = 1; k < intervals; k++) begin
      int bound = scrub_bound(busy_cycles[k], write_back);
      if (least < 0 || bound < least) least = bound;
      foreach (reads[sc]) begin
        if (host_acts[sc][k] > 0)
          tmc_tb_log::fail($sformatf(
                           "subchannel %0d: %0d host ACTs in throttled interval %0d, budget 0",
                           sc, host_acts[sc][k], k));
        if (reads[sc][k] < bound)
          tmc_tb_log::fail($sformatf(
                           "subchannel %0d: %0d scrub reads in throttled interval %0d (cycles %0d to %0d), at least %0d expected",
                           sc, reads[sc][k], k, origin + k * interval,
                           origin + (k + 1) * interval - 1, bound));
        if (scrub_acts[sc][k] < bound)
          tmc_tb_log::fail($sformatf(
                           "subchannel %0d: %0d scrub ACTs in throttled interval %0d, at least %0d expected",
                           sc, scrub_acts[sc][k], k, bound));
        if (write_back && write_backs[sc][k] < bound - 1)
          tmc_tb_log::fail($sformatf(
                           "subchannel %0d: %0d scrub write-backs in throttled interval %0d, at least %0d expected",
                           sc, write_backs[sc][k], k, bound - 1));
      end
    end
    foreach (write_queue_most[sc])
      tmc_tb_log::info($sformatf("subchannel %0d: at most %0d host writes queued", sc,
                                 write_queue_most[sc]));
    if (write_back)
      foreach (write_queue_most[sc])
      if (write_queue_most[sc] < 31)
        tmc_tb_log::fail($sformatf("subchannel %0d: host writes never filled the write queue (%0d)",
                                   sc, write_queue_most[sc]));
    if (least <= 0) tmc_tb_log::fail("scrub bound of a throttled interval is 0, nothing was checked");
    $display("METRIC %s reads %0d %0d write_backs %0d %0d least_bound %0d intervals %0d",
             name, reads[0].sum(), reads[1].sum(),
             write_backs[0].sum(), write_backs[1].sum(), least, intervals - 1);
  endtask
endclass
