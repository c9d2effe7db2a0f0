// Top-level tests, selected with +test=<name>
class tmc_tb_test;
  tmc_tb_env env;
  string     name;
  longint    lines_used[        $];
  longint    pool      [        $];
  int        next_id   [NUM_PORTS];
  longint    prac_written;

  function new(tmc_tb_env env);
    this.env = env;
    if (!$value$plusargs("test=%s", name)) name = "bringup";
    foreach (next_id[p]) next_id[p] = 0;
  endfunction

  // basic steps
  task wait_cycles(int cycles);
    repeat (cycles) @(env.tick);
  endtask

  task apb(tmc_tb_apb_op op);
    env.apb.queue.push_back(op);
    while (!op.done) @(env.tick);
  endtask

  // A shadow apply starts the search for its copy point.
  task apb_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
    tmc_tb_apb_op op = new(1, addr, data);
    apb(op);
    if (addr == SEQ_CMD_OFFSET && data[SEQ_CMD_SHADOW_APPLY_LSB] &&
        !data[SEQ_CMD_COLD_START_LSB] && !data[SEQ_CMD_SPEED_CHANGE_LSB])
      foreach (env.phys[sc]) env.phys[sc].arm_shadow(env.cycle + 1, env.cfg.shadow_tim);
    if (op.slverr != expect_error)
      tmc_tb_log::fail($sformatf(
                       "APB write %03h: PSLVERR %0d, expected %0d", addr, op.slverr, expect_error));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 0);
    tmc_tb_apb_op op = new(0, addr, 0);
    apb(op);
    if (op.slverr != expect_error)
      tmc_tb_log::fail($sformatf(
                       "APB read %03h: PSLVERR %0d, expected %0d", addr, op.slverr, expect_error));
    data = op.rdata;
  endtask

  task apb_expect(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != value)
      tmc_tb_log::fail(
        $sformatf(
        "%s: register %03h reads %08h, expected %08h under mask %08h", what, addr, data, value, mask
        ));
  endtask

  task wait_reset_release();
    while (env.in_reset || env.drive.rst_n == 0) @(env.tick);
  endtask

  // geometry, map, scheduler, PHY and the active timing set, ports last
  task program_registers(bit [3:0] ports = 4'hF, int parked_cycles = 0, bit refresh_first = 0);
    tmc_tb_config cfg = env.cfg;
    env.coverage.sample_config(cfg.ranks, cfg.banks, cfg.dev_x8, int'(cfg.page_policy),
                               cfg.tim.cl > 40, cfg.ecc_en);
    apb_write(CTRL_OFFSET, {22'b0, cfg.dev_x8, cfg.ecc_en, 8'h0});
    apb_write(GEOMETRY_OFFSET, {
              12'h0, 4'd11, 3'b0, 5'(cfg.row_bits), 6'b0, cfg.banks == 32, cfg.ranks == 2});
    apb_write(CAPACITY_LO_OFFSET, cfg.capacity_lines[31:0]);
    apb_write(CAPACITY_HI_OFFSET, {29'b0, cfg.capacity_lines[34:32]});
    apb_write(AMAP_SEL0_OFFSET, {
              2'b0,
              cfg.amap.bg_sel[1],
              2'b0,
              cfg.amap.bg_sel[0],
              2'b0,
              cfg.amap.rank_sel[0],
              2'b0,
              cfg.amap.sc_sel
              });
    apb_write(AMAP_SEL1_OFFSET, {
              2'b0,
              cfg.amap.col_sel[0],
              2'b0,
              cfg.amap.ba_sel[1],
              2'b0,
              cfg.amap.ba_sel[0],
              2'b0,
              cfg.amap.bg_sel[2]
              });
    apb_write(AMAP_SEL2_OFFSET, {
              2'b0,
              cfg.amap.col_sel[4],
              2'b0,
              cfg.amap.col_sel[3],
              2'b0,
              cfg.amap.col_sel[2],
              2'b0,
              cfg.amap.col_sel[1]
              });
    apb_write(AMAP_SEL3_OFFSET, {
              2'b0,
              cfg.amap.row_sel[1],
              2'b0,
              cfg.amap.row_sel[0],
              2'b0,
              cfg.amap.col_sel[6],
              2'b0,
              cfg.amap.col_sel[5]
              });
    for (int r = 0; r < 4; r++)
      apb_write(AMAP_SEL4_OFFSET + 4 * r, {
                2'b0,
                cfg.amap.row_sel[4*r+5],
                2'b0,
                cfg.amap.row_sel[4*r+4],
                2'b0,
                cfg.amap.row_sel[4*r+3],
                2'b0,
                cfg.amap.row_sel[4*r+2]
                });
    apb_write(SC_XOR_LO_OFFSET, cfg.amap.sc_xor[31:0]);
    apb_write(SC_XOR_HI_OFFSET, {30'b0, cfg.amap.sc_xor[33:32]});
    for (int i = 0; i < BG_W; i++) begin
      apb_write(BG0_XOR_LO_OFFSET + 8 * i, cfg.amap.bg_xor[i][31:0]);
      apb_write(BG0_XOR_HI_OFFSET + 8 * i, {30'b0, cfg.amap.bg_xor[i][33:32]});
    end
    for (int i = 0; i < BA_W; i++) begin
      apb_write(BA0_XOR_LO_OFFSET + 8 * i, cfg.amap.ba_xor[i][31:0]);
      apb_write(BA0_XOR_HI_OFFSET + 8 * i, {30'b0, cfg.amap.ba_xor[i][33:32]});
    end
    apb_write(QOS_CLASS_OFFSET, cfg.qos_class);
    apb_write(WQ_WM_OFFSET, {18'b0, 6'(cfg.wq_lwm), 2'b0, 6'(cfg.wq_hwm)});
    apb_write(BATCH_OFFSET, 32'(cfg.max_batch));
    if (cfg.ahead_current >= 0 || cfg.ahead_next >= 0) begin
      logic [31:0] ahead;
      ahead = AHEAD_RESET;
      if (cfg.ahead_current >= 0) ahead[AHEAD_CURRENT_LSB+:AHEAD_CURRENT_W] = AHEAD_CURRENT_W'(cfg.ahead_current);
      if (cfg.ahead_next >= 0) ahead[AHEAD_NEXT_LSB+:AHEAD_NEXT_W] = AHEAD_NEXT_W'(cfg.ahead_next);
      apb_write(AHEAD_OFFSET, ahead);
    end
    apb_write(AGE_CAP_OFFSET, 32'(cfg.age_cap));
    apb_write(PAGE_OFFSET, {16'(cfg.idle_timer), 14'b0, 2'(cfg.page_policy)});
    apb_write(PHY_RD_LAT_OFFSET, 32'(cfg.phy_rd_lat));
    apb_write(PHY_WR_OFF_OFFSET, 32'(cfg.phy_wr_off));
    apb_write(RD_WINDOW_OFFSET, 32'(cfg.rd_window));
    write_timing_set(ATIM_BASE, cfg.tim, 1);
    write_timing_set(STIM_BASE, cfg.shadow_tim, 0);
    apb_write(IRQ_EN_OFFSET, 32'h3F);
    apb_write(DRAM_RESET_OFFSET, 32'h3);
    if (cfg.maintenance) begin
      if (refresh_first) write_refresh();
      cold_start(parked_cycles);
      write_maintenance();
    end
    if (ports != 0) apb_write(CTRL_OFFSET, {22'b0, cfg.dev_x8, cfg.ecc_en, 4'h0, ports});
  endtask

  task write_timing_set(bit [11:0] base, tmc_timing_t set, bit verify);
    bit [31:0] timing[TIM_REGS];
    timing[TIM_T_RCD_IDX]         = 32'(set.t_rcd);
    timing[TIM_T_RP_IDX]          = 32'(set.t_rp);
    timing[TIM_T_RAS_IDX]         = 32'(set.t_ras);
    timing[TIM_T_RC_IDX]          = 32'(set.t_rc);
    timing[TIM_T_RRD_S_IDX]       = 32'(set.t_rrd_s);
    timing[TIM_T_RRD_L_IDX]       = 32'(set.t_rrd_l);
    timing[TIM_T_FAW_IDX]         = 32'(set.t_faw);
    timing[TIM_T_CCD_S_IDX]       = 32'(set.t_ccd_s);
    timing[TIM_T_CCD_L_IDX]       = 32'(set.t_ccd_l);
    timing[TIM_T_CCD_L_WR_IDX]    = 32'(set.t_ccd_l_wr);
    timing[TIM_T_WTR_S_IDX]       = 32'(set.t_wtr_s);
    timing[TIM_T_WTR_L_IDX]       = 32'(set.t_wtr_l);
    timing[TIM_T_RTP_IDX]         = 32'(set.t_rtp);
    timing[TIM_T_WR_IDX]          = 32'(set.t_wr);
    timing[TIM_CL_IDX]            = 32'(set.cl);
    timing[TIM_CWL_IDX]           = 32'(set.cwl);
    timing[TIM_T_RTRS_IDX]        = 32'(set.t_rtrs);
    timing[TIM_T_RTW_IDX]         = 32'(set.t_rtw);
    timing[TIM_T_RFC_IDX]         = 32'(set.t_rfc);
    timing[TIM_T_RFCSB_IDX]       = 32'(set.t_rfcsb);
    timing[TIM_T_REFSBRD_IDX]     = 32'(set.t_refsbrd);
    timing[TIM_T_RFM_IDX]         = 32'(set.t_rfm);
    timing[TIM_T_MRW_IDX]         = 32'(set.t_mrw);
    timing[TIM_T_MRD_IDX]         = 32'(set.t_mrd);
    timing[TIM_T_MRR_IDX]         = 32'(set.t_mrr);
    timing[TIM_T_XP_IDX]          = 32'(set.t_xp);
    timing[TIM_T_XS_IDX]          = 32'(set.t_xs);
    timing[TIM_T_CPDED_IDX]       = 32'(set.t_cpded);
    timing[TIM_T_REFI_IDX]        = 32'(set.t_refi);
    timing[TIM_T_ABO_IDX]         = 32'(set.t_abo);
    timing[TIM_T_ALERT_QUIET_IDX] = 32'(set.t_alert_quiet);
    timing[TIM_T_RDPDEN_IDX]      = 32'(set.t_rdpden);
    timing[TIM_T_WRPDEN_IDX]      = 32'(set.t_wrpden);
    for (int i = 0; i < TIM_REGS; i++) apb_write(base + 12'(4 * i), timing[i]);
    if (verify)
      for (int i = 0; i < TIM_REGS; i++)
        apb_expect(base + 12'(4 * i), 32'hFFFF, timing[i], "timing set");
  endtask

  // init program table, from instruction first on
  task load_program(tmc_seq_instr_t steps[$], int first);
    foreach (steps[i]) begin
      bit [31:0] word = '0;
      word[INSTR_CMD_OP_LSB+:INSTR_CMD_OP_W]               = steps[i].op;
      word[INSTR_CMD_SC_MASK_LSB+:INSTR_CMD_SC_MASK_W]     = steps[i].sc_mask;
      word[INSTR_CMD_RANK_MASK_LSB+:INSTR_CMD_RANK_MASK_W] = steps[i].rank_mask;
      word[INSTR_CMD_MRA_LSB+:INSTR_CMD_MRA_W]             = steps[i].mra;
      word[INSTR_CMD_MRD_LSB+:INSTR_CMD_MRD_W]             = steps[i].mrd;
      apb_write(INSTR_CMD_OFFSET + 12'(INSTR_CMD_STRIDE * (first + i)), word);
      apb_write(INSTR_WAIT_OFFSET + 12'(INSTR_CMD_STRIDE * (first + i)),
                32'(steps[i].wait_cycles));
    end
  endtask

  // The cold-start program must run before the sequencer lets anything else reach the DRAM.
  task cold_start(int parked_cycles = 0);
    bit [31:0] word = '0;
    foreach (env.cfg.cold_program[i])
      env.cfg.cold_program[i].rank_mask &= env.cfg.ranks == 2 ? 2'b11 : 2'b01;
    load_program(env.cfg.cold_program, 0);
    word[SEQ_ENTRY_COLD_LSB+:SEQ_ENTRY_COLD_W]   = '0;
    word[SEQ_ENTRY_SPEED_LSB+:SEQ_ENTRY_SPEED_W] = 6'(env.cfg.seq_cfg.speed_entry);
    apb_write(SEQ_ENTRY_OFFSET, word);
    foreach (env.phys[sc]) env.phys[sc].expect_program(env.cfg.cold_program, 0);
    wait_cycles(parked_cycles);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    wait_sequencer("cold start");
    apb_expect(SEQ_STATUS_OFFSET, 32'(1) << SEQ_STATUS_INIT_DONE_LSB,
               32'(1) << SEQ_STATUS_INIT_DONE_LSB, "init done after the cold start");
  endtask

  task wait_sequencer(string what, longint limit = 40000);
    longint    start = env.cycle;
    bit [31:0] status;
    do begin
      wait_cycles(8);
      apb_read(SEQ_STATUS_OFFSET, status);
      if (env.cycle - start > limit)
        tmc_tb_log::fail($sformatf("%s: sequencer still busy after %0d cycles", what, limit));
    end while (status[SEQ_STATUS_BUSY_LSB]);
    if (env.phys[0].shadow_pending) begin
      foreach (env.phys[sc]) env.phys[sc].commit_shadow(env.cycle);
      env.cfg.tim = env.cfg.shadow_tim;
    end
  endtask

  // PRAC, RAS and power settings, refresh last so that the debt check starts with it
  task write_maintenance();
    tmc_tb_config cfg = env.cfg;
    bit    [31:0] word;
    word = '0;
    word[PRAC_TS_PERIOD_LSB+:PRAC_TS_PERIOD_W]       = cfg.prac_cfg.ts_period;
    word[PRAC_TS_LEAD_LSB+:PRAC_TS_LEAD_W]           = cfg.prac_cfg.ts_lead;
    word[PRAC_TS_REF_EVERY_LSB+:PRAC_TS_REF_EVERY_W] = cfg.prac_cfg.ts_ref_every;
    apb_write(PRAC_TS_OFFSET, word);
    word = '0;
    word[PRAC_RAA_THR_IMT_LSB+:PRAC_RAA_THR_IMT_W] = cfg.prac_cfg.raa_imt;
    word[PRAC_RAA_THR_MMT_LSB+:PRAC_RAA_THR_MMT_W] = cfg.prac_cfg.raa_mmt;
    apb_write(PRAC_RAA_THR_OFFSET, word);
    word = '0;
    word[PRAC_RAA_DEC_RFM_LSB+:PRAC_RAA_DEC_RFM_W] = cfg.prac_cfg.raa_rfm_dec;
    word[PRAC_RAA_DEC_REF_LSB+:PRAC_RAA_DEC_REF_W] = cfg.prac_cfg.raa_ref_dec;
    apb_write(PRAC_RAA_DEC_OFFSET, word);
    word = '0;
    word[PRAC_THR_INTERVAL_LSB+:PRAC_THR_INTERVAL_W] = cfg.prac_cfg.thr_interval;
    word[PRAC_THR_ALERTS_LSB+:PRAC_THR_ALERTS_W]     = cfg.prac_cfg.thr_alerts;
    apb_write(PRAC_THR_OFFSET, word);
    apb_write(PRAC_THR_BUDGET_OFFSET, 32'(cfg.prac_cfg.thr_budget));
    write_prac_ctrl();

    write_ras();
    write_power();
    write_refresh();
  endtask

  task write_ras();
    tmc_ras_cfg_t ras = env.cfg.ras_cfg;
    apb_write(RAS_CE_THR_OFFSET, 32'(ras.ce_threshold));
    apb_write(SCRUB_INTERVAL_OFFSET, 32'(ras.scrub_interval));
    apb_write(SCRUB_START_LO_OFFSET, ras.scrub_start[31:0]);
    apb_write(SCRUB_START_HI_OFFSET, 32'(ras.scrub_start[33:32]));
    apb_write(SCRUB_END_LO_OFFSET, ras.scrub_end[31:0]);
    apb_write(SCRUB_END_HI_OFFSET, 32'(ras.scrub_end[33:32]));
    apb_write(SCRUB_CTRL_OFFSET, 32'(ras.scrub_en));
  endtask

  task write_prac_ctrl();
    tmc_prac_cfg_t prac = env.cfg.prac_cfg;
    bit     [31:0] word = '0;
    word[PRAC_CTRL_PRAC_EN_LSB]                          = prac.prac_en;
    word[PRAC_CTRL_RAA_EN_LSB]                           = prac.raa_en;
    word[PRAC_CTRL_TS_EN_LSB]                            = prac.ts_en;
    word[PRAC_CTRL_THR_EN_LSB]                           = prac.thr_en;
    word[PRAC_CTRL_RFM_COUNT_LSB+:PRAC_CTRL_RFM_COUNT_W] = prac.rfm_count;
    word[PRAC_CTRL_ACT_LIMIT_LSB+:PRAC_CTRL_ACT_LIMIT_W] = prac.act_limit;
    begin
      tmc_tb_apb_op op = new(1, PRAC_CTRL_OFFSET, word);
      apb(op);
      if (op.slverr) tmc_tb_log::fail("APB write of PRAC_CTRL: PSLVERR");
      foreach (env.phys[sc]) begin
        env.phys[sc].set_prac(prac, op.t_done + 1);
        env.phys[sc].set_cadence(prac, op.t_done + 1);
      end
    end
    prac_written = env.cycle;
  endtask

  task write_power();
    tmc_seq_cfg_t seq = env.cfg.seq_cfg;
    bit    [31:0] word = '0;
    word[SEQ_POWER_PD_EN_LSB]                        = seq.pd_en;
    word[SEQ_POWER_SR_REQ_LSB+:SEQ_POWER_SR_REQ_W]   = seq.sr_req;
    word[SEQ_POWER_PD_IDLE_LSB+:SEQ_POWER_PD_IDLE_W] = seq.pd_idle;
    apb_write(SEQ_POWER_OFFSET, word);
  endtask

  // The debt check of every rank starts in the cycle after the access phase of the write
  // that sets the enable.
  task write_refresh();
    tmc_ref_cfg_t refresh = env.cfg.ref_cfg;
    bit    [31:0] word = '0;
    word[REF_CTRL_ENABLE_LSB]                            = refresh.enable;
    word[REF_CTRL_SAME_BANK_LSB]                         = refresh.same_bank;
    word[REF_CTRL_POSTPONE_MAX_LSB+:REF_CTRL_POSTPONE_MAX_W] = refresh.postpone_max;
    word[REF_CTRL_PULLIN_MAX_LSB+:REF_CTRL_PULLIN_MAX_W] = refresh.pullin_max;
    apb_write(REF_CTRL_OFFSET, word);
    foreach (env.phys[sc])
    foreach (env.phys[sc].devices[r]) begin
      if (!refresh.enable) env.phys[sc].devices[r].stop_refresh();
      else if (!env.phys[sc].devices[r].refresh_on)
        env.phys[sc].devices[r].start_refresh(env.cycle + 1);
    end
  endtask

  task wait_idle(longint limit = 200000);
    longint start = env.cycle;
    while (!env.idle()) begin
      @(env.tick);
      if (env.cycle - start > limit)
        tmc_tb_log::fail(
          $sformatf("traffic not drained after %0d cycles, %0d bursts pending", limit, env.pending()
          ));
    end
  endtask

  // traffic
  function tmc_tb_axi_txn make(bit write, int port, longint addr, int len, int size, int burst,
                               bit partial = 0, int id = -1);
    tmc_tb_axi_txn txn = new();
    txn.is_write = write;
    txn.addr     = addr[39:0];
    txn.len      = 8'(len);
    txn.size     = 3'(size);
    txn.burst    = 2'(burst);
    txn.qos      = 4'($urandom_range(0, 15));
    txn.id       = TB_ID_W'(id >= 0 ? id : $urandom_range(0, 7));
    if (write) txn.fill(partial);
    return txn;
  endfunction

  function void send(int port, tmc_tb_axi_txn txn);
    env.masters[port].push(txn);
  endfunction

  function longint random_line();
    longint line = {1'b0, 31'($urandom), $urandom};
    return line % env.cfg.capacity_lines;
  endfunction

  // a line from a small hot set half of the time, so requests meet on lines
  function longint pool_line();
    if (pool.size() == 0) for (int i = 0; i < 48; i++) pool.push_back(random_line());
    if ($urandom_range(0, 1)) return pool[$urandom_range(0, pool.size()-1)];
    return random_line();
  endfunction

  function tmc_tb_axi_txn random_txn(int port, bit write, longint line, bit narrow);
    tmc_tb_axi_txn txn = new();
    longint        addr = line << 6;
    if (narrow) begin
      if (!txn.randomize()) tmc_tb_log::fail("descriptor randomization failed");
      if ($test$plusargs("no_wrap") && txn.burst == AXI_BURST_WRAP) txn.burst = AXI_BURST_INCR;
    end else begin
      txn.burst = AXI_BURST_INCR;
      txn.size  = 5;
      txn.len   = 8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 7) : 1);
    end
    txn.is_write = write;
    if (txn.burst == AXI_BURST_WRAP) addr += ($urandom_range(0, 63) >> txn.size) << txn.size;
    else if (narrow) addr += $urandom_range(0, 63);
    txn.addr = addr[39:0];
    if (txn.response(env.cfg.capacity_lines) == AXI_RESP_DECERR) begin
      txn.addr = 40'(((line % (env.cfg.capacity_lines - 64)) << 6) + (addr & 63));
    end
    txn.id  = TB_ID_W'($urandom_range(0, 7));
    txn.qos = 4'($urandom_range(0, 15));
    if (write) txn.fill(narrow && $urandom_range(0, 1));
    return txn;
  endfunction

  task random_traffic(int bursts_per_port, int read_share, bit narrow, bit hot);
    for (int n = 0; n < bursts_per_port; n++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint line = hot ? pool_line() : random_line();
        send(p, random_txn(p, $urandom_range(0, 99) >= read_share, line, narrow));
      end
  endtask

  function void backpressure(int rready_percent, int bready_percent, int gap_percent = 0);
    foreach (env.masters[p]) begin
      env.masters[p].rready_percent = rready_percent;
      env.masters[p].bready_percent = bready_percent;
      env.masters[p].gap_percent    = gap_percent;
    end
  endfunction

  // Refresh and power commands go on, so only traffic has to stop.
  function bit quiet(int cycles);
    foreach (env.phys[sc]) if (env.cycle - env.phys[sc].last_traffic_cycle < cycles) return 0;
    return 1;
  endfunction

  // every Alert answered before the end
  task wait_obligations(longint limit = 50000);
    longint start = env.cycle;
    foreach (env.phys[sc])
    while (env.phys[sc].obligations_open()) begin
      @(env.tick);
      if (env.cycle - start > limit)
        tmc_tb_log::fail($sformatf("Alert obligation of subchannel %0d still open at the end", sc));
    end
  endtask

  // error records of both subchannels for coverage
  task sample_ras_records();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bit [31:0] info;
      apb_read(RAS_FIRST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * sc), info);
      if (info[RAS_FIRST_INFO_VALID_LSB])
        env.coverage.sample_ras_record(int'(info[RAS_FIRST_INFO_KIND_LSB+:3]),
                                       info[RAS_FIRST_INFO_SCRUB_LSB]);
      apb_read(RAS_LAST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * sc), info);
      if (info[RAS_FIRST_INFO_VALID_LSB])
        env.coverage.sample_ras_record(int'(info[RAS_FIRST_INFO_KIND_LSB+:3]),
                                       info[RAS_FIRST_INFO_SCRUB_LSB]);
    end
  endtask

  // ends the test: everything drained, something was checked
  task finish();
    longint start;
    wait_idle();
    wait_obligations();
    start = env.cycle;
    while (!quiet(
      300
    )) begin
      @(env.tick);
      if (env.cycle - start > 100000)
        tmc_tb_log::fail("command bus never went quiet after the traffic");
    end
    if (env.scoreboard.reads_done + env.scoreboard.writes_done == 0)
      tmc_tb_log::fail("no AXI transaction was completed");
    if (name inside {"ecc_correct", "ecc_uncorrectable", "scrub_ue_pending", "scrub_race", "ras_log",
                     "scrub_poison"})
      sample_ras_records();
    tmc_tb_log::info($sformatf(
                     {
                       "%0d reads (%0d lines), %0d writes (%0d lines), ",
                       "forwards %0d merges %0d RMW %0d, row hits %0d misses %0d"
                     },
                     env.scoreboard.reads_done,
                     env.scoreboard.read_lines,
                     env.scoreboard.writes_done,
                     env.scoreboard.write_lines,
                     env.scoreboard.events[EVENT_FORWARD],
                     env.scoreboard.events[EVENT_MERGE],
                     env.scoreboard.events[EVENT_RMW],
                     env.phys[0].row_hits + env.phys[1].row_hits,
                     env.phys[0].row_misses + env.phys[1].row_misses
                     ));
    $display("TEST PASSED");
    $finish;
  endtask

  task run();
    bit    known;
    string message = env.ecc.self_test();
    if (message != "") tmc_tb_log::fail({"testbench ECC: ", message});
    tmc_tb_log::info($sformatf("test %s, %s", name, env.cfg.describe()));
    foreach (env.phys[sc]) env.phys[sc].reset_state();
    dispatch(name, known);
    if (!known) tmc_tb_log::fail({"unknown test ", name});
    finish();
  endtask

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "bringup":           test_bringup();
      "gls_bringup":       test_gls_bringup();
      "reset_traffic":     test_reset_traffic();
      "seq_rw":            test_seq_rw();
      "random_mix":        test_random_mix();
      "id_order":          test_id_order();
      "narrow":            test_narrow();
      "wrap_order":        test_wrap_order();
      "forward_batch":     test_forward_batch();
      "forward_stream":    test_forward_stream();
      "age_cap":           test_age_cap();
      "merge_race":        test_merge_race();
      "line_atomic":       test_line_atomic();
      "rob_deadlock":      test_rob_deadlock();
      "phy_timeout":       test_phy_timeout();
      "ecc_correct":       test_ecc(0);
      "ecc_uncorrectable": test_ecc(1);
      "ecc_disabled":      test_ecc_disabled();
      "perf_seq_read":     test_perf_seq_read();
      "perf_mix":          test_perf_mix();
      "latency":           test_latency();
      "checker_selftest":  test_checker_selftest();
      default:             known = 0;
    endcase
  endtask

  // APB and AXI in the first cycle after reset, then the bring-up sequence
  task test_bringup();
    tmc_tb_apb_op         first = new(0, ID_OFFSET, 0);
    tmc_tb_axi_txn        read = make(0, 0, 0, 1, 5, AXI_BURST_INCR, 0, 1);
    bit            [31:0] data;
    env.apb.queue.push_back(first);
    send(0, read);
    wait_reset_release();
    while (!first.done) @(env.tick);
    if (first.t_done != env.reset_release)
      tmc_tb_log::fail(
        $sformatf(
        "APB transfer done in cycle %0d, reset released in %0d", first.t_done, env.reset_release));
    if (first.rdata != REG_RESET[IDX_ID] || first.slverr)
      tmc_tb_log::fail($sformatf("ID reads %08h err %0d", first.rdata, first.slverr));
    if (read.t_request != env.reset_release)
      tmc_tb_log::fail(
        $sformatf(
        "AR first driven in cycle %0d, reset released in %0d", read.t_request, env.reset_release));
    wait_cycles(20);
    if (read.t_start >= 0) tmc_tb_log::fail("AR accepted while every port is disabled");

    // register access rules
    apb_expect(CTRL_OFFSET, 32'hFFFF_FFFF, REG_RESET[IDX_CTRL], "CTRL reset value");
    apb_expect(GEOMETRY_OFFSET, 32'hFFFF_FFFF, REG_RESET[IDX_GEOMETRY], "GEOMETRY reset value");
    apb_read(12'h144, data, 1);
    apb_write(12'h9FC, 32'h1, 1);
    apb_write(ID_OFFSET, 32'h0, 1);
    program_registers();
    apb_write(ATIM_BASE, 32'(env.cfg.tim.t_rcd), 1);

    // the waiting read, then a few lines written and read back
    wait_idle();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 8; i++) send(p, make(1, p, (64 * p + 8 * i) << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < 8; i++)
        send(p, make(0, (p + 1) % NUM_PORTS, (64 * p + 8 * i) << 6, 1, 5, AXI_BURST_INCR));
  endtask

  // Bring-up, then reads and writes interleaved on every port over both subchannels. It is
  // short enough for the synthesized netlist.
  task test_gls_bringup();
    longint   line;
    tmc_cmd_e kinds[4] = '{CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
    longint   reads;
    longint   writes;
    test_bringup();
    wait_idle();
    for (int i = 0; i < 8; i++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        line = 1024 + 16 * p + i;
        send(p, make(1, p, line << 6, 1, 5, AXI_BURST_INCR));
        send(p, make(0, p, (i == 0 ? 64 * p : line - 1) << 6, 1, 5, AXI_BURST_INCR));
        send((p + 1) % NUM_PORTS, make(0, p, (line ^ 1) << 6, 0, 5, AXI_BURST_INCR));
      end
    wait_idle();
    foreach (env.phys[sc]) begin
      reads  = 0;
      writes = 0;
      foreach (kinds[k])
      if (env.phys[sc].command_count.exists(kinds[k])) begin
        if (k < 2) reads += env.phys[sc].command_count[kinds[k]];
        else writes += env.phys[sc].command_count[kinds[k]];
      end
      if (reads == 0 || writes == 0)
        tmc_tb_log::fail($sformatf("subchannel %0d saw %0d reads and %0d writes", sc, reads, writes));
    end
  endtask

  task test_reset_traffic();
    tmc_tb_apb_op  first = new(0, CTRL_OFFSET, 0);
    tmc_tb_axi_txn read = make(0, 1, 0, 0, 5, AXI_BURST_INCR, 0, 2);
    wait_reset_release();
    program_registers();
    backpressure(70, 70);
    random_traffic(150, 66, 0, 1);
    wait_cycles(1500 + $urandom_range(0, 500));
    env.start_reset(4);
    wait_cycles(2);
    env.apb.queue.push_back(first);
    send(1, read);
    wait_reset_release();
    while (!first.done) @(env.tick);
    if (first.t_done != env.reset_release || first.rdata != REG_RESET[IDX_CTRL])
      tmc_tb_log::fail($sformatf(
                       "APB after reset: done %0d (release %0d) data %08h",
                       first.t_done,
                       env.reset_release,
                       first.rdata
                       ));
    if (read.t_request != env.reset_release)
      tmc_tb_log::fail("AR not driven in the first cycle after reset");
    program_registers();
    random_traffic(150, 66, 0, 1);
    wait_idle();
    for (int i = 0; i < pool.size(); i++)
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, pool[i] << 6, 1, 5, AXI_BURST_INCR));
  endtask

  task test_seq_rw();
    int lines = 512;
    wait_reset_release();
    program_registers();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < lines; i += 4)
        send(p, make(1, p, (longint'(p * lines + i)) << 6, 7, 5, AXI_BURST_INCR));
    wait_idle();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < lines; i++)
        send(p, make(0, p, (longint'(((p + 1) % NUM_PORTS) * lines + i)) << 6, 1, 5, AXI_BURST_INCR
             ));
  endtask

  task test_random_mix();
    int bursts = 400;
    void'($value$plusargs("bursts=%d", bursts));
    wait_reset_release();
    program_registers();
    backpressure(60, 60, 10);
    random_traffic(bursts, 66, 1, 1);
  endtask

  task test_id_order();
    wait_reset_release();
    program_registers();
    backpressure(25, 80);
    for (int n = 0; n < 120; n++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        longint line = pool_line();
        bit write = $urandom_range(0, 3) == 0;
        tmc_tb_axi_txn txn = make(
          write, p, line << 6, $urandom_range(0, 7), 5, AXI_BURST_INCR, 0, $urandom_range(0, 3)
        );
        if (txn.response(env.cfg.capacity_lines) != AXI_RESP_OKAY)
          txn.addr = 40'((line % 4096) << 6);
        send(p, txn);
      end
  endtask

  // narrow, unaligned, WRAP, FIXED, malformed, exclusive and out-of-range bursts
  task test_narrow();
    longint capacity;
    wait_reset_release();
    env.cfg.capacity_lines = env.cfg.capacity_lines / 2;
    capacity               = env.cfg.capacity_lines;
    program_registers();
    backpressure(70, 70, 5);
    for (int n = 0; n < 150; n++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        tmc_tb_axi_txn txn = random_txn(p, $urandom_range(0, 1), pool_line() % capacity, 1);
        int            choice = $urandom_range(0, 19);
        case (choice)
          0: txn.burst = AXI_BURST_FIXED;
          1: txn.addr = 40'((capacity + $urandom_range(0, 1000)) << 6);
          2: begin
            txn.addr  = 40'(((capacity - 1) << 6) + 32);
            txn.len   = 3;
            txn.size  = 5;
            txn.burst = AXI_BURST_INCR;
          end
          3: if (txn.burst == AXI_BURST_WRAP) txn.len = 2;
          4: txn.lock = 1;
          5: txn.size = 6;
          6: txn.burst = AXI_BURST_RSVD;
          7: if (txn.burst == AXI_BURST_WRAP && txn.size > 0) txn.addr += 1;
          8: begin
            txn.burst = AXI_BURST_INCR;
            txn.size  = 3'($urandom_range(0, 5));
            txn.addr  = (txn.addr >> 12) << 12;
            txn.len   = 8'($urandom_range(16, txn.size < 4 ? 255 : (4096 >> txn.size) - 1));
          end
          default: ;
        endcase
        if (txn.is_write) txn.fill($urandom_range(0, 1));
        send(p, txn);
      end
  endtask

  // WRAP reads whose container spans lines and starts past its first line
  task test_wrap_order();
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 64; n++) begin
      longint base = random_line() & ~longint'(3);
      for (int i = 0; i < 4; i++)
      send(n % NUM_PORTS, make(1, n % NUM_PORTS, (base + i) << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      for (int size = 2; size <= 5; size++)
      for (int k = 1; k <= 4; k++) begin
        int     len = (1 << k) - 1;
        int     container = (len + 1) << size;
        longint start;
        if (container < 128 || container > 256) continue;
        start = (base << 6) + ($urandom_range(1, container / (1 << size) - 1) << size);
        send(n % NUM_PORTS, make(0, n % NUM_PORTS, start, len, size, AXI_BURST_WRAP));
      end
      wait_idle();
    end
  endtask

  // write batch with read-back of the lines being written
  task test_forward_batch();
    env.cfg.wq_hwm    = 8;
    env.cfg.wq_lwm    = 2;
    env.cfg.max_batch = 6;
    wait_reset_release();
    program_registers();
    backpressure(90, 90);
    for (int n = 0; n < 300; n++) begin
      longint line = random_line();
      int     p = $urandom_range(0, NUM_PORTS - 1);
      send(p, make(
           1, p, line << 6, $urandom_range(0, 1), 5, AXI_BURST_INCR, $urandom_range(0, 3) == 0));
      send((p + $urandom_range(0, 1)) % NUM_PORTS, make(0, 0, line << 6, 1, 5, AXI_BURST_INCR));
      if (n % 7 == 0) send(p, make(0, p, line << 6, 1, 5, AXI_BURST_INCR));
    end
  endtask

  // read-backs of queued writes beside a streaming reader
  task test_forward_stream();
    wait_reset_release();
    program_registers();
    for (int i = 0; i < 2000; i++) send(0, make(0, 0, longint'(i) << 6, 1, 5, AXI_BURST_INCR));
    for (int n = 0; n < 200; n++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        longint line = 100000 + 16 * n + p;
        send(p, make(1, p, line << 6, 1, 5, AXI_BURST_INCR));
        send(p, make(0, p, line << 6, 1, 5, AXI_BURST_INCR));
        send(p, make(0, p, line << 6, 1, 5, AXI_BURST_INCR));
      end
  endtask

  // narrow-write flood from three ports with one reader; read latency bounded by the age cap
  task test_age_cap();
    longint        worst = 0;
    tmc_tb_axi_txn reads     [$];
    env.cfg.age_cap   = 256;
    env.cfg.wq_hwm    = 8;
    env.cfg.wq_lwm    = 4;
    env.cfg.max_batch = 0;
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 400; n++)
      for (int p = 1; p < NUM_PORTS; p++)
        send(p, make(
             1,
             p,
             (pool_line() << 6) + $urandom_range(
               0, 31
             ),
             0,
             $urandom_range(
               0, 3
             ),
             AXI_BURST_INCR,
             1
             ));
    for (int n = 0; n < 150; n++) begin
      tmc_tb_axi_txn txn = make(0, 0, random_line() << 6, 1, 5, AXI_BURST_INCR);
      reads.push_back(txn);
      send(0, txn);
    end
    wait_idle();
    foreach (reads[i])
      if (reads[i].t_done - reads[i].t_start > worst) worst = reads[i].t_done - reads[i].t_start;
    tmc_tb_log::info(
      $sformatf(
      "worst read latency under the write flood: %0d cycles, age cap %0d", worst, env.cfg.age_cap));
    if (worst > 4 * env.cfg.age_cap + 600)
      tmc_tb_log::fail($sformatf(
                       "read waited %0d cycles with an age cap of %0d", worst, env.cfg.age_cap));
  endtask

  // back-to-back half-line writes to one line with read-back
  task test_merge_race();
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 300; n++) begin
      longint line = random_line();
      int     p = $urandom_range(0, NUM_PORTS - 1);
      int     q = $urandom_range(0, 1) ? p : (p + 1) % NUM_PORTS;
      send(p, make(1, p, line << 6, 0, 5, AXI_BURST_INCR));
      send(q, make(1, q, (line << 6) + 32, 0, 5, AXI_BURST_INCR));
      if ($urandom_range(0, 1))
        send(q, make(1, q, (line << 6) + 8 * $urandom_range(0, 7), 0, 3, AXI_BURST_INCR));
      send((q + 1) % NUM_PORTS, make(0, 0, line << 6, 1, 5, AXI_BURST_INCR));
    end
  endtask

  // Full-line writes from two ports race reads of the same lines, read as two 32-byte beats
  // and as eight 8-byte beats, so a line torn between two writes shows up.
  task test_line_atomic();
    longint lines[$];
    wait_reset_release();
    program_registers();
    backpressure(80, 80, 5);
    for (int i = 0; i < 12; i++) lines.push_back(random_line());
    for (int n = 0; n < 400; n++) begin
      longint line = lines[$urandom_range(0, lines.size() - 1)];
      send(n % 2, make(1, n % 2, line << 6, 1, 5, AXI_BURST_INCR));
      if (n % 3 == 0) send(2, make(0, 2, line << 6, 7, 3, AXI_BURST_INCR));
      else send(2, make(0, 2, line << 6, 1, 5, AXI_BURST_INCR));
      send(3, make(0, 3, lines[$urandom_range(0, lines.size() - 1)] << 6, 1, 5, AXI_BURST_INCR));
    end
    wait_idle();
    tmc_tb_log::info($sformatf("%0d read lines checked whole", env.scoreboard.lines_checked));
  endtask

  // multi-ID bursts split across subchannels under R backpressure
  task test_rob_deadlock();
    wait_reset_release();
    program_registers();
    env.masters[0].rready_percent = 5;
    env.masters[0].max_reads      = 64;
    for (int n = 0; n < 200; n++) begin
      send(0, make(
           0,
           0,
           (random_line() << 6) | 40'h40,
           $urandom_range(
             1, 15
           ),
           5,
           AXI_BURST_INCR,
           0,
           $urandom_range(
             0, 7)
           ));
      for (int p = 1; p < NUM_PORTS; p++)
      send(
        p, make(
        0, p, random_line() << 6, $urandom_range(1, 7), 5, AXI_BURST_INCR, 0, $urandom_range(0, 7)
        ));
    end
  endtask

  // one read held past its window fences subchannel 0
  task test_phy_timeout();
    bit [31:0] data;
    wait_reset_release();
    env.phys[0].delay_read_index = 40;
    env.phys[0].delay_cycles     = env.cfg.rd_window + 12;
    program_registers();
    random_traffic(120, 66, 0, 1);
    wait_idle();
    apb_expect(STATUS_OFFSET, 32'h3, 32'h1, "fence status");
    apb_expect(IRQ_RAW_OFFSET, 32'h3, 32'h1, "timeout interrupt");
    if (env.phys[0].reads_issued <= env.phys[0].delay_read_index)
      tmc_tb_log::fail("too few reads on subchannel 0 to reach the held-back one");
    random_traffic(40, 50, 0, 1);
    wait_idle();
    apb_write(IRQ_STATUS_OFFSET, 32'h3F);
    apb_read(IRQ_STATUS_OFFSET, data);
  endtask

  // full lines written, reaching DRAM, then damaged and read back
  task test_ecc(bit uncorrectable);
    longint lines[$];
    wait_reset_release();
    program_registers();
    for (int i = 0; i < 64; i++) begin
      longint line = random_line();
      lines.push_back(line);
      send(i % NUM_PORTS, make(1, i % NUM_PORTS, line << 6, 1, 5, AXI_BURST_INCR));
    end
    wait_idle();
    foreach (lines[i]) begin
      dram_loc_t loc = env.cfg.decode(lines[i]);
      dram_key_t key = tmc_tb_config::key_of(loc.addr);
      longint    start = env.cycle;
      while (!env.phys[loc.sc].holds(
        key
      )) begin
        @(env.tick);
        if (env.cycle - start > 50000)
          tmc_tb_log::fail($sformatf("line %0h never written to DRAM", lines[i]));
      end
      begin
        burst_t         clean = env.phys[loc.sc].stored(key);
        burst_t         error;
        line_data_t     decoded;
        tb_ecc_result_e result;
        int             draws = 0;
        do begin
          draws++;
          if (draws > 100)
            tmc_tb_log::fail($sformatf("no error pattern of the wanted class in 100 draws at line %0h",
                                       lines[i]));
          if (uncorrectable) error = env.ecc.double_error(env.cfg.dev_x8);
          else
            error = env.ecc.device_error(env.cfg.dev_x8, $urandom_range(0, 9), i);
          result = env.ecc.decode(clean ^ error, env.cfg.dev_x8, decoded);
        end while (uncorrectable ? result != ECC_RESULT_UNCORRECTABLE :
                   result != ECC_RESULT_CORRECTED);
        if (!uncorrectable && decoded != env.ecc.data_of(clean, env.cfg.dev_x8))
          tmc_tb_log::fail("testbench decoder did not restore an injected device error");
        env.phys[loc.sc].inject(key, error);
        if (uncorrectable) begin
          env.model.uncorrectable[lines[i]]        = 1;
          env.scoreboard.poison_lines[loc.sc][key] = 1;
        end
      end
    end
    foreach (lines[i])
      send(i % NUM_PORTS, make(0, (i + 1) % NUM_PORTS, lines[i] << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    if (uncorrectable) begin
      // a partial write over a bad line is written poisoned and stays bad
      for (int i = 0; i < 8; i++) send(0, make(1, 0, (lines[i] << 6) + 8, 0, 3, AXI_BURST_INCR));
      wait_idle();
      for (int i = 0; i < 8; i++) send(1, make(0, 1, lines[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      for (int i = 8; i < 16; i++) send(2, make(1, 2, lines[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      for (int i = 8; i < 16; i++) send(3, make(0, 3, lines[i] << 6, 1, 5, AXI_BURST_INCR));
    end
  endtask

  task test_ecc_disabled();
    env.cfg.ecc_en = 0;
    wait_reset_release();
    program_registers();
    random_traffic(100, 50, 1, 1);
  endtask

  // sequential 64-byte reads from all four ports
  task test_perf_seq_read();
    int          lines = 16384;
    tb_pattern_t pattern       [NUM_SC];
    void'($value$plusargs("lines=%d", lines));
    wait_reset_release();
    program_registers();
    foreach (env.masters[p]) env.masters[p].max_reads = 64;
    for (int i = 0; i < lines; i++)
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, longint'(i) << 6, 1, 5, AXI_BURST_INCR, 0, 0));
    pattern_of_lines(0, lines, 0, pattern);
    wait_idle();
    report_utilization("seq_read_util", pattern, 0.90);
  endtask

  // random 2:1 read/write mix over every bank with closed pages
  task test_perf_mix();
    int          lines = 6000;
    longint      chosen       [     $];
    bit          writes       [     $];
    tb_pattern_t pattern      [NUM_SC];
    void'($value$plusargs("lines=%d", lines));
    env.cfg.page_policy = PAGE_CLOSED;
    wait_reset_release();
    program_registers();
    for (int i = 0; i < lines; i++) begin
      longint line = random_line();
      bit     write = $urandom_range(0, 2) == 0;
      chosen.push_back(line);
      writes.push_back(write);
      send(i % NUM_PORTS, make(write, i % NUM_PORTS, line << 6, 1, 5, AXI_BURST_INCR));
    end
    foreach (pattern[sc]) pattern[sc] = '{0, 0, 0, 0, env.cfg.ranks};
    pattern_of_list(chosen, writes, pattern);
    wait_idle();
    report_utilization("mix_util", pattern, 0.85);
  endtask

  function void pattern_of_lines(longint first, longint count, bit write,
                                 ref tb_pattern_t pattern[NUM_SC]);
    longint chosen[$];
    bit     writes[$];
    for (longint i = 0; i < count; i++) begin
      chosen.push_back(first + i);
      writes.push_back(write);
    end
    pattern_of_list(chosen, writes, pattern);
  endfunction

  // An activation is counted wherever a line's bank last served another row.
  function void pattern_of_list(longint chosen[$], bit writes[$], ref tb_pattern_t pattern[NUM_SC]);
    longint open_row[int]   [int];
    bit     groups  [NUM_SC][int];
    foreach (pattern[sc]) pattern[sc] = '{0, 0, 0, 0, env.cfg.ranks};
    foreach (chosen[i]) begin
      dram_loc_t loc = env.cfg.decode(chosen[i]);
      int        bank = int'({loc.addr.rank, loc.addr.bg, loc.addr.ba});
      if (writes[i]) pattern[loc.sc].writes++;
      else pattern[loc.sc].reads++;
      if (!open_row[loc.sc].exists(
          bank
        ) || open_row[loc.sc][bank] != loc.addr.row || env.cfg.page_policy == PAGE_CLOSED)
        pattern[loc.sc].activates++;
      open_row[loc.sc][bank]            = loc.addr.row;
      groups[loc.sc][int'(loc.addr.bg)] = 1;
    end
    foreach (pattern[sc]) pattern[sc].bank_groups = groups[sc].size();
  endfunction

  // Utilization over the middle 80 % of the data bursts, against the model bound.
  function void report_utilization(string metric, tb_pattern_t pattern[NUM_SC], real target);
    longint starts                                        [$];
    longint first;
    longint last;
    longint count = 0;
    real    measured;
    real    bound = 0;
    string  speed = env.cfg.tim.cl > 40 ? "7600" : "3200";
    foreach (env.phys[sc]) begin
      foreach (env.phys[sc].bus_starts[i]) starts.push_back(env.phys[sc].bus_starts[i]);
    end
    starts.sort();
    if (starts.size() < 100) tmc_tb_log::fail("too few data bursts to measure");
    first = starts[starts.size()/10];
    last  = starts[starts.size()*9/10];
    foreach (starts[i]) if (starts[i] >= first && starts[i] < last) count++;
    measured = 8.0 * count / (NUM_SC * real'(last - first));
    foreach (pattern[sc]) bound += env.model.bound_utilization(pattern[sc]) / NUM_SC;
    if (bound > 1.0) bound = 1.0;
    $display("METRIC %s_%s %0.3f bound %0.3f target %0.2f", metric, speed, measured, bound, target);
    env.cmd_stats.report(speed);
    env.cmd_stats.report_idle(speed, first, last);
    if (measured < target * bound)
      tmc_tb_log::fail($sformatf(
                       "%s_%s: utilization %0.3f is below %0.2f of the bound %0.3f",
                       metric,
                       speed,
                       measured,
                       target,
                       bound
                       ));
  endfunction

  // idle page hit: the row is opened by a first read, then hit by a second one
  task test_latency();
    longint worst = 0;
    int     programmed = env.cfg.programmed_latency();
    string  speed = env.cfg.tim.cl > 40 ? "7600" : "3200";
    env.cfg.idle_timer  = 65535;
    env.cfg.page_policy = PAGE_OPEN;
    wait_reset_release();
    program_registers();
    // A sample near a maintenance command is taken again, because the measurement is
    // defined with no maintenance pending.
    for (int i = 0, tries = 0; i < 16; tries++) begin
      longint        line = longint'(i) * 4096 + 1;
      tmc_tb_axi_txn opener = make(0, 0, line << 6, 1, 5, AXI_BURST_INCR);
      tmc_tb_axi_txn hit = make(0, i % NUM_PORTS, (line + 16) << 6, 1, 5, AXI_BURST_INCR);
      longint        busy = env.cfg.tim.t_rfc / 8 + 8;
      bit            disturbed = 0;
      if (tries > 64) tmc_tb_log::fail("no latency sample without maintenance nearby");
      send(0, opener);
      wait_idle();
      wait_cycles(60);
      send(i % NUM_PORTS, hit);
      wait_idle();
      foreach (env.phys[sc])
      if (env.phys[sc].last_maintenance_cycle + busy >= hit.t_start) disturbed = 1;
      if (disturbed) continue;
      if (hit.t_first_beat - hit.t_start > worst) worst = hit.t_first_beat - hit.t_start;
      i++;
    end
    $display("METRIC idle_hit_latency_%s %0d bound %0d target %0d", speed, worst, programmed,
             programmed + 10);
    if (worst > programmed + 10)
      tmc_tb_log::fail(
        $sformatf("idle page-hit latency %0d cycles, programmed latency %0d", worst, programmed));
  endtask

  // The checkers must catch hand-made violations. Each case runs on fresh models.
  function void expect_caught(string what, string part, ref int cases);
    string all = "";
    bit    found = 0;
    foreach (tmc_tb_log::captured[i]) begin
      all = {all, " | ", tmc_tb_log::captured[i]};
      if (tmc_tb_log::contains(tmc_tb_log::captured[i], part)) found = 1;
    end
    if (!found) begin
      tmc_tb_log::capture = 0;
      tmc_tb_log::fail($sformatf("checker missed %s (seen:%s)", what, all));
    end
    foreach (tmc_tb_log::captured[i])
    if (tmc_tb_log::contains(tmc_tb_log::captured[i], part)) begin
      tmc_tb_log::info($sformatf("checker caught %s: %s", what, tmc_tb_log::captured[i]));
      break;
    end
    tmc_tb_log::captured.delete();
    cases++;
  endfunction

  function tmc_phy_cmd_t command(tmc_cmd_e kind, int phase, int rank, int group, int bank, int row);
    tmc_phy_cmd_t cmd = '0;
    cmd.valid = 1;
    cmd.cmd   = kind;
    cmd.phase = 3'(phase);
    cmd.rank  = 1'(rank);
    cmd.bg    = 3'(group);
    cmd.ba    = 2'(bank);
    cmd.row   = is_column(kind) || kind == CMD_PREPB ? '0 : ROW_W'(row);
    return cmd;
  endfunction

  function void device_case(string what, string part, tmc_cmd_e kinds[$], int groups[$],
                            longint times[$], ref int cases);
    tmc_tb_ddr5_device device = new(0, 0, env.cfg);
    bit                hit;
    tmc_tb_burst       burst;
    foreach (kinds[i]) begin
      burst = device.command(command(kinds[i], 0, 0, groups[i], 0, 5), times[i], hit);
      foreach (device.violations[j]) tmc_tb_log::captured.push_back(device.violations[j]);
      device.violations.delete();
    end
    expect_caught(what, part, cases);
  endfunction

  // a PHY model out of the park, with DRAM reset released and no init program to follow
  function tmc_tb_phy_model fresh_phy(int sc = 0);
    tmc_tb_phy_model phy = new(sc, env.cfg, env.ecc, env.scoreboard, null);
    phy.init_armed = 0;
    phy.set_prac(env.cfg.prac_cfg, LONG_AGO);
    foreach (phy.init_free_at[r]) phy.init_free_at[r] = LONG_AGO;
    phy.unpark(0);
    return phy;
  endfunction

  // Commands and Alert reference cycles, as offsets from cycle 100, then 40 quiet cycles.
  function void phy_script(tmc_tb_phy_model phy, tmc_phy_cmd_t slots[$], int cycles[$],
                           int alerts[$], bit reset_low = 0, int clock_request = -1,
                           bit drive_pins = 0);
    tb_dut_out_t o;
    tb_dut_in_t  pins;
    int          last = cycles.size() > 0 ? cycles[cycles.size()-1] : 0;
    foreach (alerts[i]) if (alerts[i] > last) last = alerts[i];
    for (int c = 0; c <= last + 40; c++) begin
      o                    = '0;
      o.dram_reset_n       = reset_low ? '0 : '1;
      o.phy_clk_chg_req[0] = clock_request >= 0 && c >= clock_request;
      foreach (alerts[i]) if (alerts[i] == c) phy.pending_reference.push_back(100 + c);
      foreach (slots[i]) if (cycles[i] == c) o.phy_cmd[0][is_column(slots[i].cmd)?0 : 1] = slots[i];
      foreach (slots[i])
      if (cycles[i] == c && slots[i].cmd == CMD_NOP) begin
        o.phy_cmd[0][0]     = slots[i];
        o.phy_cmd[0][0].cmd = CMD_ACT;
      end
      phy.observe(o, 100 + c, 0, 0);
      if (drive_pins) phy.drive(100 + c + 1, 0, pins);
    end
  endfunction

  function void phy_case(string what, string part, tmc_phy_cmd_t slots[$], int cycles[$],
                         ref int cases, input int alerts[$] = '{}, input bit reset_low = 0,
                         input int clock_request = -1);
    phy_script(fresh_phy(), slots, cycles, alerts, reset_low, clock_request);
    expect_caught(what, part, cases);
  endfunction

  // An Alert window, then ACTs four cycles apart or silence
  function void abo_case(string what, string part, int acts, ref int cases);
    tmc_phy_cmd_t slots [$];
    int           cycles[$];
    for (int i = 0; i < acts; i++) begin
      slots.push_back(command(CMD_ACT, 0, 0, i, 0, 1));
      cycles.push_back(4 * i);
    end
    if (acts == 0) begin
      slots.push_back(command(CMD_PREAB, 0, 0, 0, 0, 0));
      cycles.push_back(env.cfg.tim.t_abo / 8 + 4);
    end
    phy_case(what, part, slots, cycles, cases, '{0});
  endfunction

  // commands with their own banks, straight to a fresh rank model
  function void rank_case(string what, string part, tmc_phy_cmd_t commands[$], longint times[$],
                          ref int cases);
    tmc_tb_ddr5_device device = new(0, 0, env.cfg);
    bit                hit;
    tmc_tb_burst       burst;
    foreach (commands[i]) begin
      burst = device.command(commands[i], times[i], hit);
      foreach (device.violations[j]) tmc_tb_log::captured.push_back(device.violations[j]);
      device.violations.delete();
    end
    expect_caught(what, part, cases);
  endfunction

  function void expect_clean(string what, ref int cases);
    if (tmc_tb_log::captured.size() > 0) begin
      string first = tmc_tb_log::captured[0];
      tmc_tb_log::capture = 0;
      tmc_tb_log::fail($sformatf("checker rejects %s, which keeps the rule: %s", what, first));
    end
    tmc_tb_log::info($sformatf("checker passes %s", what));
    cases++;
  endfunction

  // Script cycle of tick n of a rank whose phase starts at start, with refresh on from script
  // cycle 0 and the temperature flag on the pin from script cycle hot_from (never if negative).
  // The phase is summed without the wrap, so tick n is where it first reaches n tREFI.
  function int tick_cycle(int n, int start, int hot_from);
    longint total = start;
    for (int c = 0; c < 1000000; c++) begin
      total += hot_from >= 0 && c >= hot_from + 2 ? 16 : 8;
      if (total >= longint'(n) * longint'(env.cfg.tim.t_refi)) return c;
    end
    return -1;
  endfunction

  // A script on a fresh PHY model with refresh on from its first cycle for the rank of the
  // first command, caught or passed clean
  function void refresh_case(string what, string part, tmc_phy_cmd_t slots[$], int cycles[$],
                             bit caught, ref int cases);
    tmc_tb_phy_model phy = fresh_phy();
    phy.devices[slots[0].rank].start_refresh(100);
    phy_script(phy, slots, cycles, '{}, 0, -1, 1);
    if (caught) expect_caught(what, part, cases);
    else expect_clean(what, cases);
  endfunction

  // PRAC, refresh, power and init rules, each broken once
  function void maintenance_selftest(ref int cases);
    tmc_tb_config    cfg = env.cfg;
    longint          a = 1000;
    int              late = cfg.tim.t_abo / 8 + 3;
    int              rfm_cycles = cfg.tim.t_rfm / 8 + 2;
    tmc_tb_phy_model phy;
    tmc_tb_ddr5_device device;
    tmc_tb_ref_model model;
    int              timing_refi[2] = '{6240, 6244};
    tmc_prac_cfg_t   prac = cfg.prac_cfg;
    tmc_ref_cfg_t    refresh = cfg.ref_cfg;
    line_data_t      first_data;
    line_data_t      second_data;
    string           reason;
    cfg.prac_cfg.prac_en = 1;

    // ABO window
    cfg.prac_cfg.act_limit = 0;
    abo_case("ACT limit 0 after Alert", "limit 0", 1, cases);
    cfg.prac_cfg.act_limit = prac.act_limit;
    begin
      int design_window = cfg.tim.t_abo;
      cfg.tim.t_abo = 40;
      phy_case("window shorter than the design's", "first RFMab",
               '{command(CMD_RFMAB, 0, 0, 0, 0, 0)}, '{10}, cases, '{0});
      cfg.tim.t_abo = TIM_W'(design_window);
    end
    cfg.prac_cfg.rfm_count = 2;
    phy_case("N of 2 with an ACT after the first RFMab", "between RFMab",
             '{command(CMD_RFMAB, 0, 0, 0, 0, 0), command(CMD_ACT, 0, 0, 0, 0, 1)},
             '{2, 2 + rfm_cycles}, cases, '{0});
    phy_case("second Alert reloads the count to N", "between RFMab",
             '{
               command(CMD_RFMAB, 0, 0, 0, 0, 0),
               command(CMD_RFMAB, 0, 0, 0, 0, 0),
               command(CMD_ACT, 0, 0, 0, 0, 1)
             },
             '{2, 2 + rfm_cycles, 2 + 2 * rfm_cycles}, cases, '{0, 8});
    cfg.prac_cfg.rfm_count = 1;
    cfg.prac_cfg.act_limit = 1;
    phy_case("second Alert before the first RFMab keeps the first window's ACT count", "ACT 2",
             '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_ACT, 0, 0, 1, 0, 1)}, '{2, 9}, cases,
             '{0, 5});
    cfg.prac_cfg.rfm_count = 4;
    cfg.prac_cfg.act_limit = 2;
    phy_case("third Alert inside the sequence keeps the hold", "between RFMab",
             '{command(CMD_RFMAB, 0, 0, 0, 0, 0), command(CMD_ACT, 0, 0, 0, 0, 1)},
             '{2, 2 + rfm_cycles}, cases, '{0, 4, 10});
    prac_write_selftest(cases);
    cfg.prac_cfg.act_limit = prac.act_limit;
    cadence_selftest(cases);
    cfg.prac_cfg.rfm_count = 3;
    phy_case("rfm_count 3 behaves as 4", "between RFMab",
             '{
               command(CMD_RFMAB, 0, 0, 0, 0, 0),
               command(CMD_RFMAB, 0, 0, 0, 0, 0),
               command(CMD_RFMAB, 0, 0, 0, 0, 0),
               command(CMD_ACT, 0, 0, 0, 0, 1)
             },
             '{2, 2 + rfm_cycles, 2 + 2 * rfm_cycles, 2 + 3 * rfm_cycles}, cases, '{0});
    cfg.prac_cfg.rfm_count = prac.rfm_count;
    phy_case("tRFCsb does not postpone the window", "first RFMab",
             '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_RFMAB, 0, 0, 0, 0, 0)},
             '{0, 2 + late}, cases, '{2});
    phy_case("tRFC postpones the window, RFMab late after its end", "first RFMab",
             '{command(CMD_REFAB, 0, 0, 0, 0, 0), command(CMD_RFMAB, 0, 0, 0, 0, 0)},
             '{0, cfg.tim.t_rfc / 8 + late}, cases, '{2});
    phy_case("self-refresh entry with an obligation open", "obligation open",
             '{command(CMD_SRE, 0, 0, 0, 0, 0)}, '{2}, cases, '{0});
    phy_case("tRFM postpones the window, RFMab late after its end", "first RFMab",
             '{command(CMD_RFMAB, 0, 0, 0, 0, 0), command(CMD_RFMAB, 0, 0, 0, 0, 0)},
             '{0, cfg.tim.t_rfm / 8 + late}, cases, '{2});
    begin
      int           srx_end = 2 + cfg.tim.t_xs / 8;
      tmc_phy_cmd_t slots  [$];
      int           cycles [$];
      phy_case("tXS postpones the window, RFMab late after its end", "first RFMab",
               '{
                 command(CMD_SRE, 0, 0, 0, 0, 0),
                 command(CMD_SRX, 0, 0, 0, 0, 0),
                 command(CMD_RFMAB, 0, 0, 0, 0, 0)
               },
               '{0, 2, srx_end + late}, cases, '{4});
      slots  = '{command(CMD_SRE, 0, 0, 0, 0, 0), command(CMD_SRX, 0, 0, 0, 0, 0)};
      cycles = '{0, 2};
      for (int i = 0; i <= int'(cfg.prac_cfg.act_limit); i++) begin
        slots.push_back(command(CMD_ACT, 0, 0, i, 0, 1));
        cycles.push_back(srx_end + 2 + 4 * i);
      end
      phy_case("tXS postpones the window, ACTs after its end still counted", "limit", slots,
               cycles, cases, '{4});
    end
    phy_case("REFab in the reference cycle", "reference cycle of an Alert",
             '{command(CMD_REFAB, 0, 0, 0, 0, 0)}, '{2}, cases, '{2});
    cfg.prac_cfg.rfm_count = 1;
    phy_case("PRAC-1 with a second RFMab", "no Alert obligation open",
             '{command(CMD_RFMAB, 0, 0, 0, 0, 0), command(CMD_RFMAB, 0, 0, 0, 0, 0)},
             '{2, 2 + rfm_cycles}, cases, '{0});
    cfg.prac_cfg.rfm_count = prac.rfm_count;

    // quiet rule: the rank's own Alert ends the quiet time of its PREpb, and SRE goes first
    begin
      int quiet_cycles = (cfg.tim.t_alert_quiet + 7) / 8;
      phy = fresh_phy();
      phy.place_edge("PREPB", 1, 0, 1);
      phy_script(phy,
                 '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_PREPB, 0, 0, 0, 0, 0),
                   command(CMD_SRE, 0, 0, 0, 0, 0)},
                 '{0, 20, 20 + quiet_cycles}, '{}, 0, -1, 1);
      expect_caught("self-refresh entry before the rank's own Alert", "before its own Alert",
                    cases);
    end

    // refresh phase and debt, each rule at its boundary and one CK or one REF beyond
    begin
      tmc_timing_t  timing = cfg.tim;
      tmc_phy_cmd_t ref_last = command(CMD_REFAB, 7, 0, 0, 0, 0);
      tmc_phy_cmd_t ref_first = command(CMD_REFAB, 0, 0, 0, 0, 0);
      tmc_phy_cmd_t sre = command(CMD_SRE, 0, 0, 0, 0, 0);
      int           rfc = cfg.tim.t_rfc / 8 + 2;
      int           first;
      int           second;
      int           exit_cycle;
      cfg.ref_cfg.postpone_max = 1;
      cfg.ref_cfg.pullin_max   = 2;
      cfg.tim.t_refi           = 6243;
      first  = tick_cycle(1, 0, -1);
      second = tick_cycle(2, 0, -1);
      refresh_case("REFab in the cycle of the tick at the postponement limit", "", '{ref_last},
                   '{second}, 0, cases);
      refresh_case("REFab one CK after the tick at the postponement limit", "lost", '{ref_first},
                   '{second + 1}, 1, cases);
      refresh_case("ACT in the cycle after the tick that brings the debt to the limit", "",
                   '{command(CMD_ACT, 7, 0, 0, 0, 1)}, '{first + 1}, 0, cases);
      refresh_case("ACT one CK later, two cycles after that tick",
                   "to a rank at its refresh postponement limit", '{command(CMD_ACT, 0, 0, 0, 0, 1)},
                   '{first + 2}, 1, cases);

      // REFsb counts with the last bank address of its round
      refresh_case("REFsb completing its round in the cycle of the tick at the limit", "",
                   '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_REFSB, 0, 0, 0, 1, 0),
                     command(CMD_REFSB, 0, 0, 0, 2, 0), command(CMD_REFSB, 7, 0, 0, 3, 0)},
                   '{10, 20, 30, second}, 0, cases);
      refresh_case("REFsb completing its round one CK after that tick", "lost",
                   '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_REFSB, 0, 0, 0, 1, 0),
                     command(CMD_REFSB, 0, 0, 0, 2, 0), command(CMD_REFSB, 0, 0, 0, 3, 0)},
                   '{10, 20, 30, second + 1}, 1, cases);

      // rank 1 starts half a tREFI ahead
      second = tick_cycle(2, int'(cfg.tim.t_refi) / 2, -1);
      refresh_case("REFab to rank 1 in the cycle of its tick at the limit", "",
                   '{command(CMD_REFAB, 7, 1, 0, 0, 0)}, '{second}, 0, cases);
      refresh_case("REFab to rank 1 one CK after its tick at the limit", "rank 1: refresh tick",
                   '{command(CMD_REFAB, 0, 1, 0, 0, 0)}, '{second + 1}, 1, cases);

      // self-refresh holds the phase at 0 and keeps the debt, the SRE cycle counts and the
      // SRX cycle does not
      exit_cycle = first + 200;
      second     = exit_cycle + tick_cycle(1, 0, -1) + 1;
      refresh_case("SRE in the tick cycle, REFab at the first tick after SRX", "",
                   '{sre, command(CMD_SRX, 0, 0, 0, 0, 0), ref_last}, '{first, exit_cycle, second},
                   0, cases);
      refresh_case("SRE in the tick cycle, REFab one CK after the first tick after SRX", "lost",
                   '{sre, command(CMD_SRX, 0, 0, 0, 0, 0), ref_first},
                   '{first, exit_cycle, second + 1}, 1, cases);

      // The flag acts two cycles after the pin. A tREFI of 6240 moves the tick if it acted one
      // cycle earlier, and one of 6244 if it acted one cycle later.
      cfg.temp_high[0] = 1;
      foreach (timing_refi[i]) begin
        cfg.tim.t_refi = REFI_W'(timing_refi[i]);
        second         = tick_cycle(2, 0, 1);
        refresh_case($sformatf("REFab at the tick at the limit with the flag set, tREFI %0d",
                               timing_refi[i]), "", '{ref_last}, '{second}, 0, cases);
        refresh_case($sformatf("REFab one CK after that tick with the flag set, tREFI %0d",
                               timing_refi[i]), "lost", '{ref_first}, '{second + 1}, 1, cases);
      end
      cfg.temp_high[0] = 0;
      cfg.tim.t_refi   = 6243;

      // the pull-in limit, for every REF whichever unit issues it
      cfg.ref_cfg.pullin_max = 1;
      refresh_case("REFab down to the pull-in limit", "", '{ref_first}, '{10}, 0, cases);
      refresh_case("REFab one past the pull-in limit", "pull-in limit", '{ref_first, ref_first},
                   '{10, 10 + rfc}, 1, cases);
      cfg.ref_cfg.pullin_max = 0;
      refresh_case("REFsb at the pull-in limit", "pull-in limit",
                   '{command(CMD_REFSB, 0, 0, 0, 0, 0)}, '{10}, 1, cases);
      refresh_case("REFab past the pull-in limit right before SRE", "pull-in limit",
                   '{ref_first, sre}, '{10, 10 + rfc}, 1, cases);
      refresh_case("REFab at the pull-in limit in the cycle of a tick", "", '{ref_first},
                   '{first}, 0, cases);
      refresh_case("REFab at the pull-in limit one CK before a tick", "pull-in limit",
                   '{ref_last}, '{first - 1}, 1, cases);
      cfg.tim     = timing;
      cfg.ref_cfg = refresh;
    end
    refresh_case("REFsb twice in one round", "twice in one round",
                 '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_REFSB, 0, 0, 0, 0, 0)},
                 '{10, 12 + cfg.tim.t_rfcsb / 8}, 1, cases);
    rank_case("tRFCsb", "ACT tRFCsb",
              '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_ACT, 0, 0, 3, 0, 1)},
              '{a, a + cfg.tim.t_rfcsb - 1}, cases);
    rank_case("tREFSBRD", "ACT tREFSBRD",
              '{command(CMD_REFSB, 0, 0, 0, 0, 0), command(CMD_ACT, 0, 0, 3, 1, 1)},
              '{a, a + cfg.tim.t_refsbrd - 1}, cases);

    // RAA
    cfg.prac_cfg.raa_en  = 1;
    cfg.prac_cfg.raa_mmt = 2;
    rank_case("RAA above the maximum threshold", "maximum threshold",
              '{
                command(CMD_ACT, 0, 0, 0, 0, 1),
                command(CMD_PREPB, 0, 0, 0, 0, 0),
                command(CMD_ACT, 0, 0, 0, 0, 1),
                command(CMD_PREPB, 0, 0, 0, 0, 0),
                command(CMD_ACT, 0, 0, 0, 0, 1)
              },
              '{a, a + 100, a + 300, a + 400, a + 600}, cases);
    cfg.prac_cfg = prac;
    cfg.prac_cfg.prac_en = 1;

    // power states and mode registers
    rank_case("SRE inside the alert quiet time", "SRE alert quiet",
              '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_PREPB, 0, 0, 0, 0, 0),
                command(CMD_SRE, 0, 0, 0, 0, 0)},
              '{a, a + 100, a + 100 + cfg.tim.t_rp}, cases);
    rank_case("PDE inside the alert quiet time", "PDE alert quiet",
              '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_PDE, 0, 0, 0, 0, 0)}, '{a, a + 10},
              cases);
    rank_case("tRDPDEN", "PDE tRDPDEN",
              '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_RD, 0, 0, 0, 0, 0),
                command(CMD_PDE, 0, 0, 0, 0, 0)},
              '{a, a + 300, a + 300 + cfg.tim.t_rdpden - 1}, cases);
    rank_case("command in power-down", "in power-down",
              '{command(CMD_PDE, 0, 0, 0, 0, 0), command(CMD_ACT, 0, 0, 0, 0, 1)}, '{a, a + 100},
              cases);
    rank_case("tCPDED", "PDX tCPDED",
              '{command(CMD_PDE, 0, 0, 0, 0, 0), command(CMD_PDX, 0, 0, 0, 0, 0)},
              '{a, a + cfg.tim.t_cpded - 1}, cases);
    rank_case("tXP", "ACT tXP",
              '{command(CMD_PDE, 0, 0, 0, 0, 0), command(CMD_PDX, 0, 0, 0, 0, 0),
                command(CMD_ACT, 0, 0, 0, 0, 1)},
              '{a, a + 50, a + 50 + cfg.tim.t_xp - 1}, cases);
    rank_case("command in self-refresh", "in self-refresh",
              '{command(CMD_SRE, 0, 0, 0, 0, 0), command(CMD_REFAB, 0, 0, 0, 0, 0)}, '{a, a + 100},
              cases);
    rank_case("tXS", "ACT tXS",
              '{command(CMD_SRE, 0, 0, 0, 0, 0), command(CMD_SRX, 0, 0, 0, 0, 0),
                command(CMD_ACT, 0, 0, 0, 0, 1)},
              '{a, a + 50, a + 50 + cfg.tim.t_xs - 1}, cases);
    rank_case("tMRW", "ACT tMRW",
              '{mode_command(CMD_MRW, 0, 8'h08), command(CMD_ACT, 0, 0, 0, 0, 1)},
              '{a, a + cfg.tim.t_mrw - 1}, cases);
    rank_case("tMRD", "MRW tMRD",
              '{mode_command(CMD_MRW, 0, 8'h08), mode_command(CMD_MRW, 2, 8'h00)},
              '{a, a + cfg.tim.t_mrd - 1}, cases);
    rank_case("tMRR", "ACT tMRR",
              '{mode_command(CMD_MRR, 0, 8'h00), command(CMD_ACT, 0, 0, 0, 0, 1)},
              '{a, a + cfg.tim.t_mrr - 1}, cases);

    // init program, DRAM reset and clock change
    phy = fresh_phy();
    phy.init_armed = 1;
    foreach (phy.init_free_at[r]) phy.init_free_at[r] = NEVER;
    phy_script(phy, '{command(CMD_ACT, 0, 0, 0, 0, 1)}, '{0}, '{});
    expect_caught("ACT before the init program", "before the init program", cases);
    phy = fresh_phy();
    phy.expect_program(cfg.cold_program, 0);
    phy_script(phy, '{mode_command(CMD_MRW, cfg.cold_program[0].mra, cfg.cold_program[0].mrd + 1)}, '{0}, '{});
    expect_caught("wrong program command", "during the init program", cases);
    phy = fresh_phy();
    phy.expect_program(cfg.cold_program, 0);
    phy_script(phy, '{
                 mode_command(CMD_MRW, cfg.cold_program[0].mra, cfg.cold_program[0].mrd),
                 mode_command(CMD_MRW, cfg.cold_program[1].mra, cfg.cold_program[1].mrd),
                 mode_command(CMD_MRW, cfg.cold_program[2].mra, cfg.cold_program[2].mrd),
                 mode_command(CMD_MPC, 0, cfg.cold_program[3].mrd),
                 mode_command(CMD_MPC, 0, cfg.cold_program[5].mrd)
               }, '{0, 10, 20, 30, 40}, '{});
    expect_caught("program wait too short", "after the previous program command", cases);
    phy = fresh_phy();
    phy.expect_program(cfg.cold_program, 0);
    phy_script(phy, '{
                 mode_command(CMD_MRW, cfg.cold_program[0].mra, cfg.cold_program[0].mrd),
                 mode_command(CMD_MRW, cfg.cold_program[1].mra, cfg.cold_program[1].mrd),
                 mode_command(CMD_MRW, cfg.cold_program[2].mra, cfg.cold_program[2].mrd),
                 mode_command(CMD_MPC, 0, cfg.cold_program[3].mrd),
                 mode_command(CMD_MPC, 0, cfg.cold_program[5].mrd),
                 mode_command(CMD_MPC, 0, cfg.cold_program[5].mrd)
               }, '{0, 10, 20, 30, 520, 560}, '{});
    expect_caught("program command repeated after the program", "no program command due", cases);
    phy = fresh_phy();
    phy.expect_program(cfg.cold_program, 0, 1);
    phy_script(phy, '{
                 command(CMD_PREAB, 0, 0, 0, 0, 0),
                 mode_command(CMD_MRW, cfg.cold_program[0].mra, cfg.cold_program[0].mrd),
                 command(CMD_REFAB, 0, 0, 0, 0, 0)
               }, '{0, 20, 40}, '{});
    expect_caught("REFab inside a program after a drain", "inside the program", cases);
    phy_case("command with DRAM reset asserted", "DRAM reset",
             '{command(CMD_ACT, 0, 0, 0, 0, 1)}, '{2}, cases, '{}, 1);
    phy_case("clock-change request with a rank awake", "rank 0 awake", '{}, '{}, cases, '{}, 0, 2);

    // a torn line in the reference model
    model       = new(cfg);
    first_data  = {16{32'h1111_1111}};
    second_data = {16{32'h2222_2222}};
    model.add_write(1, 0, 77, 10, first_data, '1);
    model.complete_write(1, 77, 20);
    model.add_write(2, 1, 77, 30, second_data, '1);
    reason = model.torn(77, 25, 40, {second_data[511:256], first_data[255:0]}, '1);
    if (reason != "") tmc_tb_log::fail(reason);
    expect_caught("torn line", "torn", cases);
    reason = model.torn(77, 25, 40, second_data, '1);
    if (reason != "") begin
      tmc_tb_log::capture = 0;
      tmc_tb_log::fail({"line check rejects a whole line: ", reason});
    end

    cfg.prac_cfg = prac;
    cfg.ref_cfg  = refresh;
  endfunction

  // PRAC_CTRL rewritten to next from script cycle from on, inside the window of an Alert
  // whose R is script cycle 0. The self-test runs with two ranks, so a clean script serves
  // rank 1 as well.
  function void prac_write_case(string what, string part, tmc_prac_cfg_t next, int from,
                                tmc_phy_cmd_t slots[$], int cycles[$], int alerts[$],
                                ref int cases);
    tmc_tb_phy_model phy = fresh_phy();
    tmc_phy_cmd_t    other = command(CMD_RFMAB, 0, 1, 0, 0, 0);
    if (part == "") begin
      slots.push_back(other);
      cycles.push_back(2);
    end
    phy.set_prac(next, 100 + from);
    phy_script(phy, slots, cycles, alerts);
    if (part == "") expect_clean(what, cases);
    else expect_caught(what, part, cases);
  endfunction

  // Each Alert keeps the ACT limit and RFM count of the cycle after its edge, whatever is
  // written to PRAC_CTRL while its window is open.
  function void prac_write_selftest(ref int cases);
    tmc_prac_cfg_t saved = env.cfg.prac_cfg;
    tmc_prac_cfg_t next;
    int            rfm_cycles = env.cfg.tim.t_rfm / 8 + 2;
    tmc_phy_cmd_t  three[$];
    tmc_phy_cmd_t  four[$];
    tmc_phy_cmd_t  rfm = command(CMD_RFMAB, 0, 0, 0, 0, 0);
    tmc_phy_cmd_t  act = command(CMD_ACT, 0, 0, 0, 0, 1);
    for (int i = 0; i < 4; i++) four.push_back(command(CMD_ACT, 0, 0, i, 0, 1));
    three = four[0:2];
    three.push_back(command(CMD_PREAB, 0, 0, 0, 0, 0));
    three.push_back(rfm);

    // limit lowered from 3 to 0 two cycles after R
    env.cfg.prac_cfg.rfm_count = 1;
    env.cfg.prac_cfg.act_limit = 3;
    next                       = env.cfg.prac_cfg;
    next.act_limit             = 0;
    prac_write_case("limit lowered inside a window, three ACTs", "", next, 3, three,
                    '{0, 4, 8, 14, 23}, '{0}, cases);
    prac_write_case("limit lowered inside a window, four ACTs", "limit 3", next, 3, four,
                    '{0, 4, 8, 12}, '{0}, cases);
    prac_write_case("Alert after the limit was lowered", "limit 0", next, 3,
                    '{act, command(CMD_ACT, 0, 0, 1, 0, 1)}, '{4, 12}, '{0, 10}, cases);

    // limit raised from 0 to 3 two cycles after R
    env.cfg.prac_cfg.act_limit = 0;
    next.act_limit             = 3;
    prac_write_case("limit raised inside a window", "limit 0", next, 3, '{act}, '{4}, '{0},
                    cases);

    // RFM count changed inside a window
    env.cfg.prac_cfg.act_limit = 0;
    next                       = env.cfg.prac_cfg;
    next.rfm_count             = 4;
    prac_write_case("RFM count raised inside a window, ACT after its one RFMab", "", next, 3,
                    '{rfm, act}, '{5, 5 + rfm_cycles}, '{0}, cases);
    env.cfg.prac_cfg.rfm_count = 4;
    next.rfm_count             = 1;
    prac_write_case("RFM count lowered inside a window, ACT after one RFMab", "between RFMab",
                    next, 3, '{rfm, act}, '{5, 5 + rfm_cycles}, '{0}, cases);
    env.cfg.prac_cfg = saved;
  endfunction

  // Timing-safe mode from script cycle 0 with period 100, lead 10 and PRAC-1, so the first
  // point is at script cycle 102 and its window runs to 102 + G + 2.
  function void cadence_case(string what, string part, tmc_phy_cmd_t slots[$], int cycles[$],
                             ref int cases, input int alerts[$] = '{});
    tmc_prac_cfg_t   saved = env.cfg.prac_cfg;
    tmc_tb_phy_model phy;
    env.cfg.prac_cfg.ts_en        = 1;
    env.cfg.prac_cfg.rfm_count    = 1;
    env.cfg.prac_cfg.ts_period    = 16'd100;
    env.cfg.prac_cfg.ts_lead      = 12'd10;
    env.cfg.prac_cfg.ts_ref_every = 1;
    phy                           = fresh_phy();
    phy.set_cadence(env.cfg.prac_cfg, 100);
    phy_script(phy, slots, cycles, alerts);
    env.cfg.prac_cfg = saved;
    expect_caught(what, part, cases);
  endfunction

  function void cadence_selftest(ref int cases);
    tmc_phy_cmd_t idle = command(CMD_PREAB, 0, 0, 0, 0, 0);
    cadence_case("cadence RFMab missing", "cadence RFMab of point 1", '{idle}, '{80}, cases);
    cadence_case("ACT inside the cadence window", "inside the cadence window",
                 '{command(CMD_ACT, 0, 0, 0, 0, 1)}, '{95}, cases);
    cadence_case("PDE inside the cadence window", "CMD_PDE CK",
                 '{command(CMD_PDE, 0, 1, 0, 0, 0)}, '{95}, cases);
    cadence_case("MRW inside the cadence window", "CMD_MRW CK",
                 '{mode_command(CMD_MRW, 8'h10, 8'h01)}, '{95}, cases);
    cadence_case("REFab of a point moved by an obligation never issued", "no REFab for cadence point 1",
                 '{command(CMD_RFMAB, 0, 0, 0, 0, 0), command(CMD_RFMAB, 0, 1, 0, 0, 0), idle},
                 '{100, 101, 170}, cases, '{95});
    cadence_case("second REFab to a rank at one point", "no cadence command",
                 '{command(CMD_REFAB, 0, 0, 0, 0, 0)}, '{140}, cases);
  endfunction

  function tmc_phy_cmd_t mode_command(tmc_cmd_e kind, bit [7:0] address, bit [7:0] data);
    tmc_phy_cmd_t cmd = '0;
    cmd.valid = 1;
    cmd.cmd   = kind;
    cmd.mra   = kind == CMD_MPC ? 8'h0 : address;
    cmd.mrd   = kind == CMD_MRR ? 8'h0 : data;
    return cmd;
  endfunction

  task test_checker_selftest();
    int          cases = 0;
    tmc_timing_t saved = env.cfg.tim;
    longint      a = 1000;
    tmc_tb_log::capture = 1;
    env.cfg.tim.t_faw   = 40;
    env.cfg.tim.t_rc    = env.cfg.tim.t_ras + env.cfg.tim.t_rp + 20;
    env.cfg.ranks       = 2;
    device_case("tRCD", "RD tRCD", '{CMD_ACT, CMD_RD}, '{0, 0}, '{a, a + env.cfg.tim.t_rcd - 1},
                cases);
    device_case("tRAS", "PREpb tRAS", '{CMD_ACT, CMD_PREPB}, '{0, 0},
                '{a, a + env.cfg.tim.t_ras - 1}, cases);
    device_case("ACT to an open bank", "ACT to open bank", '{CMD_ACT, CMD_ACT}, '{0, 0},
                '{a, a + 500}, cases);
    device_case("RD to a closed bank", "closed bank", '{CMD_RD}, '{0}, '{a}, cases);
    device_case("tRP", "ACT tRP", '{CMD_ACT, CMD_PREPB, CMD_ACT}, '{0, 0, 0},
                '{a, a + env.cfg.tim.t_ras, a + env.cfg.tim.t_ras + env.cfg.tim.t_rp - 1}, cases);
    device_case("tRC", "ACT tRC", '{CMD_ACT, CMD_PREPB, CMD_ACT}, '{0, 0, 0},
                '{a, a + env.cfg.tim.t_ras, a + env.cfg.tim.t_rc - 1}, cases);
    device_case("tRRD_S", "ACT tRRD_S", '{CMD_ACT, CMD_ACT}, '{0, 1},
                '{a, a + env.cfg.tim.t_rrd_s - 1}, cases);
    device_case("tFAW", "ACT tFAW", '{CMD_ACT, CMD_ACT, CMD_ACT, CMD_ACT, CMD_ACT},
                '{0, 1, 2, 3, 4}, '{a, a + 8, a + 16, a + 24, a + env.cfg.tim.t_faw - 1}, cases);
    device_case("tCCD_S", "RD tCCD_S", '{CMD_ACT, CMD_ACT, CMD_RD, CMD_RD}, '{0, 1, 0, 1},
                '{a, a + 100, a + 300, a + 300 + env.cfg.tim.t_ccd_s - 1}, cases);
    device_case("tCCD_L_WR", "WR tCCD_L_WR", '{CMD_ACT, CMD_WR, CMD_WR}, '{0, 0, 0},
                '{a, a + 300, a + 300 + env.cfg.tim.t_ccd_l_wr - 1}, cases);
    device_case("tWTR_L", "RD tWTR_L", '{CMD_ACT, CMD_WR, CMD_RD}, '{0, 0, 0},
                '{a, a + 300, a + 300 + env.cfg.tim.cwl + 8 + env.cfg.tim.t_wtr_l - 1}, cases);
    device_case("tWTR_S", "RD tWTR_S", '{CMD_ACT, CMD_ACT, CMD_WR, CMD_RD}, '{0, 1, 0, 1},
                '{a, a + 100, a + 300, a + 300 + env.cfg.tim.cwl + 8 + env.cfg.tim.t_wtr_s - 1},
                cases);
    device_case("tRTP", "PREpb tRTP", '{CMD_ACT, CMD_RD, CMD_PREPB}, '{0, 0, 0},
                '{a, a + 300, a + 300 + env.cfg.tim.t_rtp - 1}, cases);
    device_case("tWR", "PREpb tWR", '{CMD_ACT, CMD_WR, CMD_PREPB}, '{0, 0, 0},
                '{a, a + 300, a + 300 + env.cfg.tim.cwl + 8 + env.cfg.tim.t_wr - 1}, cases);
    device_case("RDA auto-precharge", "ACT tRP", '{CMD_ACT, CMD_RDA, CMD_ACT}, '{0, 0, 0},
                '{a, a + 300, a + 300 + env.cfg.tim.t_rtp + env.cfg.tim.t_rp - 1}, cases);
    device_case("REFab with a bank open", "REFAB with bank 0 open", '{CMD_ACT, CMD_REFAB}, '{0, 0},
                '{a, a + 500}, cases);
    device_case("tRFC", "inside tRFC", '{CMD_REFAB, CMD_ACT}, '{0, 0},
                '{a, a + env.cfg.tim.t_rfc - 1}, cases);
    device_case("second REFab inside tRFC", "REFAB inside tRFC", '{CMD_REFAB, CMD_REFAB}, '{0, 0},
                '{a, a + env.cfg.tim.t_rfc - 1}, cases);
    device_case("tRFM", "inside tRFM", '{CMD_RFMAB, CMD_ACT}, '{0, 0},
                '{a, a + env.cfg.tim.t_rfm - 1}, cases);
    device_case("alert quiet time", "alert quiet", '{CMD_ACT, CMD_PREPB, CMD_REFAB}, '{0, 0, 0},
                '{a, a + 400, a + 400 + env.cfg.tim.t_rp}, cases);

    // bus-wide rules at the PHY model
    phy_case("phase 7 spill", "CA bus",
             '{command(CMD_ACT, 7, 0, 0, 0, 1), command(CMD_PREPB, 0, 0, 1, 0, 0)}, '{0, 1}, cases);
    phy_case("slot overlap", "CA bus",
             '{command(CMD_RD, 2, 0, 0, 0, 0), command(CMD_PREPB, 3, 0, 1, 0, 0)}, '{0, 0}, cases);
    phy_case("slot rule", "slot 0", '{command(CMD_NOP, 1, 0, 0, 0, 1)}, '{0}, cases);
    phy_case("unused fields", "unused fields", '{command(CMD_PREAB, 1, 0, 2, 0, 0)}, '{0}, cases);
    phy_case("rank switch", "data bus",
             '{
               command(CMD_ACT, 0, 0, 0, 0, 1),
               command(CMD_ACT, 0, 1, 0, 0, 1),
               command(CMD_RD, 0, 0, 0, 0, 0),
               command(CMD_RD, 0, 1, 0, 0, 0)
             },
             '{0, 20, 40, 41}, cases);
    phy_case("tRTW", "tRTW",
             '{
               command(CMD_ACT, 0, 0, 0, 0, 1),
               command(CMD_ACT, 0, 0, 1, 0, 1),
               command(CMD_RD, 0, 0, 0, 0, 0),
               command(CMD_WR, 0, 0, 1, 0, 0)
             },
             '{0, 20, 40, 41}, cases);
    phy_case("missing write data", "not driven",
             '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_WR, 0, 0, 0, 0, 0)}, '{0, 20}, cases);
    env.cfg.prac_cfg.prac_en = 1;
    abo_case("ACT limit after Alert", "limit", env.cfg.prac_cfg.act_limit + 1, cases);
    abo_case("no RFMab in the ABO window", "no RFMab", 0, cases);
    maintenance_selftest(cases);
    env.cfg.prac_cfg.prac_en = 0;
    tmc_tb_log::capture = 0;
    env.cfg.tim         = saved;
    env.cfg.ranks       = 1;
    tmc_tb_log::info($sformatf("checker self-test: %0d violations caught", cases));

    // and a short run through the design
    wait_reset_release();
    program_registers();
    send(0, make(1, 0, 64, 1, 5, AXI_BURST_INCR));
    wait_idle();
    send(1, make(0, 1, 64, 1, 5, AXI_BURST_INCR));
  endtask
endclass
