// Top-level tests of auto-precharge timing, program progress, maintenance repeats, power-down
// entry and write batches
class tmc_tb_rules_test extends tmc_tb_raa_test;
  typedef struct {
    longint   cycle;
    tmc_cmd_e kind;
    int       row;
    int       column;
    bit       waiting;
  } batch_step_t;

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "rda_tras":              test_rda_tras();
      "wra_tras":              test_wra_tras();
      "program_refresh_dense": test_program_refresh_dense();
      "maint_repeat_shadow":   test_maint_repeat_shadow();
      "pde_debt":              test_pde_debt();
      "batch_max_exact":       test_batch_max_exact();
      "batch_low_watermark":   test_batch_low_watermark();
      "checker_selftest": begin
        rules_selftest();
        super.dispatch(test, known);
      end
      default:                 super.dispatch(test, known);
    endcase
  endtask

  function longint command_total(tmc_cmd_e kind);
    longint total = 0;
    foreach (env.phys[sc]) if (env.phys[sc].command_count.exists(kind)) total += env.phys[sc].command_count[kind];
    return total;
  endfunction

  // Single-line writes, then single-line reads of the same lines in another order. With the
  // closed page policy every access is its own ACT and RDA or WRA.
  task closed_page_lines(int count, bit reads);
    longint lines[$];
    env.cfg.page_policy = PAGE_CLOSED;
    env.cfg.idle_timer  = 16'h40;
    wait_reset_release();
    program_registers();
    for (int i = 0; i < count; i++) begin
      lines.push_back(random_line());
      send(i % NUM_PORTS, make(1, i % NUM_PORTS, lines[i] << 6, 1, 5, AXI_BURST_INCR));
      if (i % 16 == 15) wait_cycles(40);
    end
    wait_idle();
    if (!reads) return;
    lines.shuffle();
    foreach (lines[i]) begin
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, lines[i] << 6, 1, 5, AXI_BURST_INCR));
      if (i % 16 == 15) wait_cycles(40);
    end
    wait_idle();
  endtask

  // tRAS 52 against tRCD 26 and tRTP 12, so an RDA right at tRCD would precharge at 38
  task test_rda_tras();
    if (env.cfg.tim.t_ras <= env.cfg.tim.t_rcd + env.cfg.tim.t_rtp)
      tmc_tb_log::fail("rda_tras needs tRAS above tRCD + tRTP");
    closed_page_lines(96, 1);
    require_case("RD or RDA", command_total(CMD_RDA) + command_total(CMD_RD));
  endtask

  // tRAS 120, so CWL + 8 + tWR (80) is shorter than tRAS - tRCD (94)
  task test_wra_tras();
    env.cfg.tim.t_ras = 120;
    env.cfg.tim.t_rc  = env.cfg.tim.t_ras + env.cfg.tim.t_rp;
    if (env.cfg.tim.cwl + 8 + env.cfg.tim.t_wr >= env.cfg.tim.t_ras - env.cfg.tim.t_rcd)
      tmc_tb_log::fail("wra_tras needs CWL + 8 + tWR below tRAS - tRCD");
    closed_page_lines(96, 0);
    require_case("WR or WRA", command_total(CMD_WRA) + command_total(CMD_WR));
  endtask

  // Refresh enabled before the cold start, a RESET of subchannel A alone that puts its ticks
  // behind those of B, then a WAIT long enough for every rank to reach P. The MRW must still
  // issue. The bound adds to the program's own cycles one tREFI, within which every urgent REFab
  // is on the slots, one more tREFI for the ticks that fall due meanwhile, and one tRFC per rank
  // for the REFab that run back to back, plus 64 cycles for the MPC, the MRW and the END.
  task test_program_refresh_dense();
    int     reset_length = 46;
    int     wait_length = 1416;
    longint start;
    longint bound;
    if (env.cfg.ranks != 2) tmc_tb_log::fail("program_refresh_dense needs two ranks");
    env.cfg.ref_cfg.enable       = 1;
    env.cfg.ref_cfg.postpone_max = 4;
    env.cfg.ref_cfg.pullin_max   = 4;
    env.cfg.cold_program.delete();
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h05));
    env.cfg.cold_program.push_back(
        tmc_tb_config::instruction(SEQ_RESET, 8'd0, 8'd0, reset_length, 2'b01, '0));
    env.cfg.cold_program.push_back(
        tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, wait_length, '0, '0));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd0, 8'h08));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    mask_ranks(env.cfg.cold_program);
    bound = reset_length + wait_length + 2 * ((env.cfg.tim.t_refi + 7) / 8) +
        4 * ((env.cfg.tim.t_rfc + 7) / 8) + 64;
    fork
      begin
        while (env.phys[0].parked || env.phys[1].parked) @(env.tick);
        start = env.cycle;
        tmc_tb_log::info($sformatf("program started in cycle %0d, bound %0d cycles", start, bound));
        while (!program_finished()) begin
          @(env.tick);
          if (env.cycle - start > bound)
            tmc_tb_log::fail($sformatf("init program not finished %0d cycles after the cold start",
                                       bound));
        end
        tmc_tb_log::info($sformatf("program commands done in %0d cycles", env.cycle - start));
      end
    join_none
    wait_reset_release();
    program_registers(4'hF, 0, 1);
    require_case("REFab issued during the program", env.phys[0].program_refs + env.phys[1].program_refs);
    backpressure(90, 90, 5);
    random_traffic(60, 66, 0, 1);
    wait_idle();
  endtask

  function bit program_finished();
    foreach (env.phys[sc]) for (int r = 0; r < env.cfg.ranks; r++) if (!env.phys[sc].init_done(r)) return 0;
    return 1;
  endfunction

  // Shadow applies while traffic still keeps rows open, so that each quiesce closes them
  task test_maint_repeat_shadow();
    tmc_timing_t first = env.cfg.tim;
    tmc_timing_t second = env.cfg.tim;
    second.t_rp   = first.t_rp + 10;
    second.t_ras  = first.t_ras + 6;
    second.t_rc   = first.t_rc + 16;
    second.t_rfc  = first.t_rfc + 40;
    second.t_refi = first.t_refi - 400;
    wait_reset_release();
    program_registers();
    backpressure(90, 90, 5);
    for (int n = 0; n < 6; n++) begin
      tmc_timing_t next = n % 2 == 0 ? second : first;
      random_traffic(100, 66, 0, 1);
      wait_cycles($urandom_range(100, 400));
      write_timing_set(STIM_BASE, next, 0);
      env.cfg.shadow_tim = next;
      apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_SHADOW_APPLY_LSB);
      wait_sequencer("shadow apply", 200000);
    end
    wait_idle();
    require_case("PREab", command_total(CMD_PREAB));
  endtask

  // Light traffic with idle gaps, so ticks meet ranks that are idle and awake
  task test_pde_debt();
    env.cfg.ref_cfg.enable       = 1;
    env.cfg.ref_cfg.postpone_max = 4;
    env.cfg.ref_cfg.pullin_max   = 0;
    env.cfg.tim.t_refi           = 2071;
    env.cfg.shadow_tim.t_refi    = 2071;
    env.cfg.seq_cfg.pd_en        = 1;
    env.cfg.seq_cfg.pd_idle      = 16'd16;
    wait_reset_release();
    program_registers();
    while (env.cycle < 60000) begin
      for (int i = $urandom_range(1, 3); i > 0; i--) begin
        int p = $urandom_range(0, NUM_PORTS - 1);
        send(p, make($urandom_range(0, 2) == 0, p, random_line() << 6, 1, 5, AXI_BURST_INCR));
      end
      wait_idle();
      wait_cycles($urandom_range(4, 120));
    end
    require_case("PDE", command_total(CMD_PDE));
    require_case("REF", command_total(CMD_REFAB) + command_total(CMD_REFSB));
  endtask

  // Lines of one row block (every subchannel, bank group, bank and column of one row address)
  // that fall on subchannel 0, rank 0 and the given bank group and bank
  function void lines_of_bank(longint block, int group, int bank, ref longint found[$]);
    longint span = longint'(1) << (env.cfg.map_bits - env.cfg.row_bits);
    longint base = (block % (longint'(1) << env.cfg.row_bits)) * span;
    for (longint i = 0; i < span; i++) begin
      dram_loc_t loc = env.cfg.decode(base + i);
      if (loc.sc == 0 && loc.addr.rank == 0 && int'(loc.addr.bg) == group &&
          int'(loc.addr.ba) == bank)
        found.push_back(base + i);
    end
  endfunction

  // A stream of row-hit reads to one bank of subchannel A on every port, and once it runs,
  // full-line writes to other banks of A. Refresh is off so that no PREab closes the read row.
  // Each port keeps 24 reads outstanding, below its reorder quota, and together they keep
  // the read queue full. A write batch that gives way to the reads splits into runs that the
  // low watermark check cannot follow, so a test may ask for more rounds, each on new rows.
  task batch_stream(int writes, int rounds);
    env.cfg.age_cap        = 16'hFFFF;
    env.cfg.ref_cfg.enable = 0;
    foreach (env.masters[p]) env.masters[p].max_reads = 24;
    wait_reset_release();
    program_registers();
    for (int round = 0; round < rounds; round++) begin
      longint read_lines [$];
      longint write_lines[$];
      longint read_block = $urandom_range(0, 1000);
      longint write_block = read_block + 7;
      if (round > 0 && env.phys[0].batch_low_ends > 0) break;
      lines_of_bank(read_block, 0, 0, read_lines);
      for (int group = 1; group < 8 && write_lines.size() < writes; group++)
        for (int bank = 0; bank < 4 && write_lines.size() < writes; bank++) begin
          longint one[$];
          lines_of_bank(write_block, group, bank, one);
          write_lines.push_back(one[$urandom_range(0, one.size() - 1)]);
        end
      if (read_lines.size() == 0 || write_lines.size() < writes)
        tmc_tb_log::fail("address map leaves too few lines for the batch stream");
      for (int i = 0; i < 4 * 120; i++)
        send(i % NUM_PORTS, make(0, i % NUM_PORTS, read_lines[i % read_lines.size()] << 6, 1, 5,
                                 AXI_BURST_INCR));
      wait_cycles(120);
      foreach (write_lines[i])
        send(i % 2, make(1, i % 2, write_lines[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
    end
    tmc_tb_log::info($sformatf("longest run of WR on A %0d, WR checked against the batch rules %0d",
                               env.phys[0].batch_longest, env.phys[0].batch_checked));
    require_case("WR checked against the batch rules", env.phys[0].batch_checked);
  endtask

  task test_batch_max_exact();
    env.cfg.wq_hwm    = 10;
    env.cfg.wq_lwm    = 2;
    env.cfg.max_batch = 3;
    batch_stream(28, 1);
  endtask

  task test_batch_low_watermark();
    env.cfg.wq_hwm    = 12;
    env.cfg.wq_lwm    = 4;
    env.cfg.max_batch = 64;
    batch_stream(14, 6);
    require_case("write batch reaching the low watermark", env.phys[0].batch_low_ends);
  endtask

  // Each rule of this file broken once, and kept once at its boundary
  function void rules_device_case(string what, string part, tmc_phy_cmd_t commands[$],
                                  longint times[$], bit caught, ref int cases);
    tmc_tb_ddr5_device device = new(0, 0, env.cfg);
    bit                hit;
    tmc_tb_burst       burst;
    foreach (commands[i]) begin
      burst = device.command(commands[i], times[i], hit);
      foreach (device.violations[j]) tmc_tb_log::captured.push_back(device.violations[j]);
      device.violations.delete();
    end
    if (caught) expect_caught(what, part, cases);
    else expect_clean(what, cases);
  endfunction

  function tmc_tb_phy_model batch_phy(tmc_tb_scoreboard board);
    tmc_tb_phy_model phy = new(0, env.cfg, env.ecc, board, null);
    tmc_daddr_t      read_address = '0;
    longint          waiting[$] = '{77};
    phy.init_armed = 0;
    foreach (phy.init_free_at[r]) phy.init_free_at[r] = LONG_AGO;
    phy.unpark(0);
    read_address.row = 5;
    board.host_reads[0][tmc_tb_config::key_of(read_address)] = waiting;
    board.read_accept_cycle[77] = 0;
    board.read_port[77]         = 0;
    board.port_read_lines[0]    = 1;
    board.host_writes_in[0]       = 8;
    board.host_writes_answered[0] = 8;
    phy.devices[0].open[0]     = 1;
    phy.devices[0].open_row[0] = 5;
    return phy;
  endfunction

  // WR to bank group 1 in the given cycles, with a row-hit read to bank 0 queued throughout
  // and the RD of another host read in cycle read_at. Each step adds a command before the WR
  // of its cycle: an ACT to bank group 1 (a read waits for row 9), or an RD to bank group 2 of
  // a line with a partial write pending and, with waiting set, a host read for it as well. In
  // cycle unready the read bank is closed, so no read is ready then.
  function void batch_case(string what, string part, int batch_max, int low, bit caught,
                           ref int cases, input longint writes[$], input batch_step_t steps[$] = '{},
                           input longint read_at = 95, input longint unready = -1);
    tmc_tb_scoreboard board = new(env.cfg, env.model, env.coverage);
    tmc_tb_phy_model  phy;
    tmc_daddr_t       closed_address = '0;
    tmc_daddr_t       host_address = '0;
    longint           waiting[$] = '{78};
    int               saved_max = env.cfg.max_batch;
    int               saved_low = env.cfg.wq_lwm;
    env.cfg.max_batch = batch_max;
    env.cfg.wq_lwm    = low;
    phy               = batch_phy(board);
    closed_address.bg  = 1;
    closed_address.row = 9;
    board.host_reads[0][tmc_tb_config::key_of(closed_address)] = waiting;
    host_address.bg  = 3;
    host_address.row = 2;
    for (longint c = 30; c <= writes[$]; c++) begin
      if (c == unready) phy.devices[0].open[0] = 0;
      phy.batch_observe(c);
      phy.devices[0].open[0] = 1;
      if (c == read_at) phy.batch_read(tmc_tb_config::key_of(host_address), c);
      foreach (steps[i])
      if (steps[i].cycle == c) begin
        if (steps[i].kind == CMD_ACT) phy.batch_act(command(CMD_ACT, 0, 0, 1, 0, steps[i].row), c);
        else batch_fill_read(board, phy, steps[i], c);
      end
      foreach (writes[i])
      if (writes[i] == c) phy.batch_write(command(CMD_WR, 0, 0, 1, 0, 0), 8 * c, c);
    end
    env.cfg.max_batch = saved_max;
    env.cfg.wq_lwm    = saved_low;
    if (caught) expect_caught(what, part, cases);
    else expect_clean(what, cases);
  endfunction

  // The RD as the PHY model sees it, then the scoreboard's view of it, which takes the RD for
  // the host read while one waits
  function void batch_fill_read(tmc_tb_scoreboard board, tmc_tb_phy_model phy, batch_step_t step,
                                longint c);
    tmc_daddr_t address = '0;
    dram_key_t  key;
    longint     served[$];
    address.bg  = 2;
    address.row = ROW_W'(step.row);
    address.col = LCOL_W'(step.column);
    key         = tmc_tb_config::key_of(address);
    board.partial_pending[0][key] = 1;
    if (step.waiting && !board.host_reads[0].exists(key)) board.host_reads[0][key] = '{79};
    phy.batch_read(key, c);
    if (board.host_reads[0].exists(key)) board.host_reads[0][key] = served;
  endfunction

  function void rules_selftest();
    int          cases = 0;
    tmc_timing_t saved = env.cfg.tim;
    int          saved_ranks = env.cfg.ranks;
    longint      a = 1000;
    tmc_phy_cmd_t pde = command(CMD_PDE, 0, 0, 0, 0, 0);
    int          first;
    longint      five[$] = '{100, 101, 102, 103, 104};
    tmc_tb_log::capture = 1;
    env.cfg.ranks       = 2;

    // internal precharge of RDA and WRA against tRAS
    env.cfg.tim.t_ras = 52;
    rules_device_case("RDA whose internal precharge is before tRAS", "RDA auto-precharge tRAS",
                      '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_RDA, 0, 0, 0, 0, 0)},
                      '{a, a + env.cfg.tim.t_rcd}, 1, cases);
    rules_device_case("RDA whose internal precharge is at tRAS", "",
                      '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_RDA, 0, 0, 0, 0, 0)},
                      '{a, a + env.cfg.tim.t_ras - env.cfg.tim.t_rtp}, 0, cases);
    env.cfg.tim.t_ras = 120;
    rules_device_case("WRA whose internal precharge is before tRAS", "WRA auto-precharge tRAS",
                      '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_WRA, 0, 0, 0, 0, 0)},
                      '{a, a + env.cfg.tim.t_rcd}, 1, cases);
    rules_device_case("WRA whose internal precharge is at tRAS", "",
                      '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_WRA, 0, 0, 0, 0, 0)},
                      '{a, a + env.cfg.tim.t_ras - env.cfg.tim.cwl - 8 - env.cfg.tim.t_wr}, 0,
                      cases);
    rules_device_case("ACT inside tRP of a WRA internal precharge", "ACT tRP",
                      '{command(CMD_ACT, 0, 0, 0, 0, 1), command(CMD_WRA, 0, 0, 0, 0, 0),
                        command(CMD_ACT, 0, 0, 0, 0, 2)},
                      '{a, a + 200, a + 200 + env.cfg.tim.cwl + 8 + env.cfg.tim.t_wr +
                        env.cfg.tim.t_rp - 1}, 1, cases);
    env.cfg.tim = saved;

    // the same maintenance command to one rank
    phy_case("PREab to one rank two cycles apart", "repeated 2 cycles after",
             '{command(CMD_PREAB, 0, 0, 0, 0, 0), command(CMD_PREAB, 0, 0, 0, 0, 0)}, '{0, 2},
             cases);
    phy_script(fresh_phy(), '{command(CMD_PREAB, 0, 0, 0, 0, 0), command(CMD_PREAB, 0, 0, 0, 0, 0),
                              command(CMD_PREAB, 0, 1, 0, 0, 0)}, '{0, 3, 4}, '{});
    expect_clean("PREab to one rank three cycles apart and to the other rank in between", cases);

    // power-down entry and the refresh debt
    env.cfg.tim.t_refi = 6243;
    first = tick_cycle(1, 0, -1);
    refresh_case("PDE in the cycle after a tick", "refresh debt of rank 0 at 1", '{pde},
                 '{first + 1}, 1, cases);
    refresh_case("PDE in the cycle of a tick", "refresh debt of rank 0 at 0, 1 in the next",
                 '{pde}, '{first}, 1, cases);
    refresh_case("PDE in the cycle before a tick", "", '{pde}, '{first - 1}, 0, cases);
    env.cfg.tim = saved;

    // write batches
    batch_case("five WR in a batch of BATCH.max 4", "WR 5 of one write batch", 4, 0, 1, cases, five);
    batch_case("five WR in a batch of BATCH.max 5", "", 5, 0, 0, cases, five);
    batch_case("five WR with the ACT of a waiting read before the third, BATCH.max 4", "", 4, 0,
               0, cases, five, '{'{102, CMD_ACT, 9, 0, 0}});
    batch_case("five WR with an ACT to a row no read waits for, BATCH.max 4",
               "WR 5 of one write batch", 4, 0, 1, cases, five, '{'{102, CMD_ACT, 8, 0, 0}});
    batch_case("five WR with a fill read before the third, BATCH.max 4", "WR 5 of one write batch",
               4, 0, 1, cases, five, '{'{102, CMD_RD, 3, 1, 0}});
    batch_case("five WR with the second RD of a line with a partial write and a host read before the third, BATCH.max 4",
               "", 4, 0, 0, cases, five, '{'{97, CMD_RD, 3, 1, 1}, '{102, CMD_RD, 3, 1, 0}});
    batch_case("five WR, the last three 16 cycles after the second with a fill read between, BATCH.max 4",
               "", 4, 0, 0, cases, '{100, 101, 117, 118, 119}, '{'{108, CMD_RD, 3, 1, 0}});
    batch_case("five WR, the last three 15 cycles after the second with a fill read between, BATCH.max 4",
               "WR 5 of one write batch", 4, 0, 1, cases, '{100, 101, 116, 117, 118},
               '{'{108, CMD_RD, 3, 1, 0}});
    batch_case("WR after the queue fell to the low watermark 4", "fell to the low watermark", 64, 4,
               1, cases, five);
    batch_case("WR down to the low watermark 3", "", 64, 3, 0, cases, five);
    batch_case("WR after the low watermark 4, no read ready 5 cycles before the last RD",
               "fell to the low watermark", 64, 4, 1, cases, five, '{}, 85, 80);
    batch_case("WR after the low watermark 4, no read ready 2 cycles before the last RD", "", 64, 4,
               0, cases, five, '{}, 85, 83);
    batch_case("WR after the low watermark 4 past the ACT of a waiting read, in a batch started by watermark",
               "fell to the low watermark", 64, 4, 1, cases, five, '{'{102, CMD_ACT, 9, 0, 0}});
    batch_case("WR after the low watermark 4 past the ACT of a waiting read, no read ready 2 cycles before the last RD",
               "", 64, 4, 0, cases, five, '{'{102, CMD_ACT, 9, 0, 0}}, 85, 83);

    tmc_tb_log::capture = 0;
    env.cfg.tim         = saved;
    env.cfg.ranks       = saved_ranks;
    tmc_tb_log::info($sformatf("checker self-test of the scheduling and power rules: %0d cases", cases));
  endfunction
endclass
