// Testbench environment: builds the agents and models and advances them once per cycle
class tmc_tb_env;
  tmc_tb_config     cfg;
  tmc_tb_ecc        ecc;
  tmc_tb_ref_model  model;
  tmc_tb_coverage   coverage;
  tmc_tb_scoreboard scoreboard;
  tmc_tb_axi_master masters         [NUM_PORTS];
  tmc_tb_apb_driver apb;
  tmc_tb_phy_model  phys            [   NUM_SC];
  tmc_tb_cmd_stats  cmd_stats;

  tb_dut_in_t       drive;
  event             tick;
  longint           cycle;
  bit               in_reset;
  bit               was_in_reset;
  int               reset_left;
  longint           reset_release;
  longint           max_cycles;
  longint           stall_limit;
  longint           last_progress;
  longint           port_disabled_at[NUM_PORTS];
  bit               clk_acked       [   NUM_SC];
  tmc_tb_seq_park   park;
  bit               irq_high;
  longint           irq_rose;

  function new();
    tmc_tb_phy_model subchannels[$];
    cfg        = new();
    ecc        = new();
    model      = new(cfg);
    coverage   = new();
    scoreboard = new(cfg, model, coverage);
    apb        = new();
    for (int p = 0; p < NUM_PORTS; p++) begin
      masters[p]          = new(p, scoreboard);
      port_disabled_at[p] = 0;
    end
    for (int sc = 0; sc < NUM_SC; sc++) phys[sc] = new(sc, cfg, ecc, scoreboard, coverage);
    foreach (phys[sc]) subchannels.push_back(phys[sc]);
    park = new(subchannels);
    cmd_stats = new(cfg);
    drive         = '0;
    cycle         = 0;
    in_reset      = 1;
    was_in_reset  = 1;
    reset_left    = 8;
    reset_release = -1;
    max_cycles    = 400000;
    stall_limit   = 20000;
    last_progress = 0;
    irq_high      = 0;
    irq_rose      = -1;
  endfunction

  function void start_reset(int cycles);
    reset_left = cycles;
  endfunction

  function int pending();
    int total = 0;
    foreach (masters[p]) total += masters[p].pending();
    return total;
  endfunction


  function bit idle();
    foreach (phys[sc]) if (!phys[sc].idle()) return 0;
    return pending() == 0;
  endfunction

  function void step(tb_dut_out_t o);
    bit deep_reset;
    bit next_reset;
    cycle++;
    tmc_tb_log::cycle = cycle;
    in_reset          = !drive.rst_n;
    deep_reset        = in_reset && was_in_reset;

    // observe the cycle that just ended
    apb.observe(o, cycle, deep_reset, in_reset);
    if (apb.ctrl_written) begin
      apb.ctrl_written = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (masters[p].enabled && !apb.ctrl_value[p]) port_disabled_at[p] = cycle;
        masters[p].set_enable(apb.ctrl_value[p] || cycle < port_disabled_at[p] + 3, cycle);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!apb.ctrl_value[p] && masters[p].enabled && cycle >= port_disabled_at[p] + 3)
        masters[p].set_enable(0, cycle);
      masters[p].observe(o, cycle, in_reset, deep_reset);
      if (masters[p].last_progress > last_progress) last_progress = masters[p].last_progress;
      coverage.sample_occupancy(p, masters[p].reads_outstanding, masters[p].writes_out.size());
      if (masters[p].r_stalled) coverage.sample_backpressure(p, 0);
      if (masters[p].b_stalled) coverage.sample_backpressure(p, 1);
    end
    if (!in_reset) park.observe(o, apb.finished, cycle);
    if (o.irq && !irq_high) irq_rose = cycle;
    irq_high = o.irq;
    foreach (phys[sc]) phys[sc].observe(o, cycle, deep_reset, in_reset);
    cmd_stats.host_held = 0;
    foreach (masters[p]) begin
      if (masters[p].read_queue.size() > 0 && masters[p].reads_outstanding >= masters[p].max_reads)
        cmd_stats.host_held = 1;
      if (masters[p].write_queue.size() > 0 &&
          masters[p].writes_out.size() + masters[p].w_queue.size() >= masters[p].max_writes)
        cmd_stats.host_held = 1;
    end
    cmd_stats.observe(o, cycle, in_reset);
    if (deep_reset && (o.irq || o.phy_clk_chg_req != 0 || o.dram_reset_n != 0))
      tmc_tb_log::fail("o_irq, clock-change request or DRAM reset high in reset");

    // watchdog
    if (cycle > max_cycles) tmc_tb_log::fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (pending() == 0 || in_reset) last_progress = cycle;
    if (cycle - last_progress > stall_limit) begin
      dump_pending();
      tmc_tb_log::fail(
        $sformatf(
        "watchdog: no AXI response for %0d cycles with %0d bursts pending", stall_limit, pending()
        ));
    end

    // inputs of the next cycle
    next_reset = reset_left > 0;
    if (next_reset && !in_reset) begin
      tmc_tb_log::info("reset asserted");
      reset_models();
    end
    if (!next_reset && in_reset) reset_release = cycle + 1;
    if (reset_left > 0) reset_left--;
    was_in_reset = in_reset;

    drive.rst_n  = !next_reset;
    apb.drive();
    apb.put(drive);
    foreach (masters[p]) begin
      masters[p].drive(cycle, next_reset);
      masters[p].put(drive);
    end
    foreach (phys[sc]) phys[sc].drive(cycle + 1, next_reset, drive);
    drive.phy_ready = '1;
    timing_switch();
    ->tick;
  endfunction

  // The checkers take the new timing set in the cycle the PHY acknowledges the clock change.
  function void timing_switch();
    bit acked = 0;
    foreach (phys[sc]) if (phys[sc].clk_ack && !clk_acked[sc]) acked = 1;
    foreach (phys[sc]) clk_acked[sc] = phys[sc].clk_ack;
    if (!acked) return;
    tmc_tb_log::info("clock change acknowledged, checkers take the shadow timing set");
    cfg.tim = cfg.shadow_tim;
  endfunction

  function void dump_pending();
    foreach (masters[p]) begin
      tmc_tb_log::info($sformatf(
                       "port %0d: queued %0d writes %0d reads, AW valid %0d, W beats waiting %0d, AR valid %0d",
                       p,
                       masters[p].write_queue.size(),
                       masters[p].read_queue.size(),
                       masters[p].awvalid,
                       masters[p].w_queue.size(),
                       masters[p].arvalid
                       ));
      if (masters[p].awvalid) tmc_tb_log::info({"AW waiting: ", masters[p].aw_current.describe()});
      if (masters[p].arvalid) tmc_tb_log::info({"AR waiting: ", masters[p].ar_current.describe()});
      foreach (masters[p].reads_out[id])
      foreach (masters[p].reads_out[id][i]) begin
        tmc_tb_axi_txn txn = masters[p].reads_out[id][i];
        tmc_tb_log::info(
          $sformatf(
          "outstanding since %0d, %0d beats seen: %s", txn.t_start, txn.beats_seen, txn.describe()
          ));
      end
      foreach (masters[p].writes_out[i])
      tmc_tb_log::info($sformatf(
                       "outstanding since %0d: %s",
                       masters[p].writes_out[i].t_start,
                       masters[p].writes_out[i].describe()
                       ));
    end
  endfunction

  // Work in flight is lost. The DRAM content becomes the reference image, and a burst whose
  // write data never arrived is left as undefined content.
  function void reset_models();
    longint lines[$];
    foreach (masters[p]) begin
      masters[p].flush();
      masters[p].set_enable(0, cycle);
    end
    apb.ctrl_value = 32'h100;
    park.restart();
    foreach (model.history[line]) lines.push_back(line);
    foreach (lines[i]) begin
      dram_loc_t         loc = cfg.decode(lines[i]);
      dram_key_t         key = tmc_tb_config::key_of(loc.addr);
      tmc_tb_ddr5_device device = phys[loc.sc].devices[loc.addr.rank];
      if (device.storage.exists(key) && !device.storage[key].filled) model.reseed(lines[i], '0, 0);
      else if (device.storage.exists(key))
        model.reseed(lines[i], ecc.data_of(device.storage[key].data, cfg.dev_x8), 1);
      else model.reseed(lines[i], '0, 1);
    end
    foreach (phys[sc]) begin
      foreach (phys[sc].devices[r]) begin
        tmc_tb_ddr5_device device = phys[sc].devices[r];
        foreach (device.storage[key])
        if (!device.storage[key].filled) begin
          burst_t garbage;
          for (int u = 0; u < NUM_UI; u++) garbage[u] = {$urandom, $urandom};
          device.storage[key] = new(garbage, 1);
        end
      end
      phys[sc].reset_state();
    end
    scoreboard.flush();
  endfunction
endclass
