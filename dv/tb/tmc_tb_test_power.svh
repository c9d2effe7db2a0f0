// Top-level tests of the init and power sequencer and the RAS logger with its scrubber
class tmc_tb_power_test extends tmc_tb_maint_test;

  tmc_seq_instr_t speed_program[$];
  // lines that damaged_lines has handed out
  bit             damage_drawn   [longint];

  function new(tmc_tb_env env);
    super.new(env);
  endfunction

  virtual task dispatch(string test, output bit known);
    known = 1;
    case (test)
      "mrr_capture":       test_mrr_capture();
      "power_down":        test_power_down();
      "self_refresh":      test_self_refresh();
      "speed_change":      test_speed_change();
      "shadow_apply":      test_shadow_apply();
      "alert_power_down":  test_alert_power_down();
      "scrub_ue_pending":  test_scrub_ue_pending();
      "scrub_race":        test_scrub_race();
      "scrub_poison":      test_scrub_poison();
      "ras_log":           test_ras_log();
      "ras_clear":         test_ras_clear();
      "reset_sequencer":   test_reset_sequencer();
      default:             super.dispatch(test, known);
    endcase
  endtask

  // power state of every enabled rank, from SEQ_STATUS
  task wait_power(int state, string what, longint limit = 60000);
    longint    start = env.cycle;
    bit [31:0] status;
    bit        done;
    do begin
      wait_cycles(16);
      apb_read(SEQ_STATUS_OFFSET, status);
      done = 1;
      for (int sc = 0; sc < NUM_SC; sc++)
        for (int r = 0; r < env.cfg.ranks; r++)
          if (int'(status[SEQ_STATUS_PWR0_LSB+4*sc+2*r+:2]) != state) done = 0;
      if (env.cycle - start > limit)
        tmc_tb_log::fail($sformatf("%s: SEQ_STATUS %08h after %0d cycles", what, status, limit));
    end while (!done);
  endtask

  function void expect_device_power(tmc_tb_ddr5_device::power_e state, string what);
    foreach (env.phys[sc])
    for (int r = 0; r < env.cfg.ranks; r++)
    if (env.phys[sc].devices[r].power != state)
      tmc_tb_log::fail($sformatf("%s: rank %0d of subchannel %0d is in state %s", what, r, sc,
                                 env.phys[sc].devices[r].power.name()));
  endfunction

  task traffic_and_check(int bursts);
    backpressure(90, 90, 5);
    random_traffic(bursts, 66, 0, 1);
    wait_idle();
  endtask

  // MRR of a register the program wrote and of one only the device knows
  task test_mrr_capture();
    bit [31:0] data;
    bit [ 7:0] secret[NUM_SC];
    // The devices lose their mode registers while the DRAM reset pin is low, so the value is
    // planted once both pins have risen.
    foreach (env.phys[sc]) secret[sc] = 8'($urandom_range(1, 254));
    fork
      begin
        while (env.phys[0].dram_reset_low || env.phys[1].dram_reset_low) @(env.tick);
        foreach (env.phys[sc])
        foreach (env.phys[sc].devices[r]) env.phys[sc].devices[r].mode_register[8'd45] = secret[sc];
      end
    join_none
    env.cfg.cold_program.delete();
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd10, 8'h5C));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRR, 8'd10, 8'h00, 0, '1, 2'b01));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 40));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h05));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 480));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h04));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_MRR, 8'd45, 8'h00, 0, '1, 2'b01));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 40));
    env.cfg.cold_program.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    wait_reset_release();
    program_registers();
    apb_read(SEQ_MRR_OFFSET, data);
    if (!data[SEQ_MRR_VALID_LSB] || data[SEQ_MRR_DATA0_LSB+:8] != secret[0] ||
        data[SEQ_MRR_DATA1_LSB+:8] != secret[1])
      tmc_tb_log::fail($sformatf("SEQ_MRR reads %08h, devices hold %02h and %02h", data, secret[0],
                                 secret[1]));
    foreach (env.phys[sc])
    if (env.phys[sc].devices[0].mode_register[8'd10] != 8'h5C)
      tmc_tb_log::fail($sformatf("MR10 of subchannel %0d not written", sc));
    traffic_and_check(50);
  endtask

  // bursts of traffic with idle gaps long enough for power-down
  task test_power_down();
    longint entries = 0;
    env.cfg.seq_cfg.pd_en   = 1;
    env.cfg.seq_cfg.pd_idle = 16'd48;
    wait_reset_release();
    program_registers();
    for (int n = 0; n < 12; n++) begin
      random_traffic(20, 66, 0, 1);
      wait_idle();
      wait_cycles($urandom_range(100, 600));
    end
    foreach (env.phys[sc])
    if (env.phys[sc].command_count.exists(CMD_PDE)) entries += env.phys[sc].command_count[CMD_PDE];
    require_case("power-down entries", entries);
    report_refresh({"power_down_", speed()});
  endtask

  task test_self_refresh();
    wait_reset_release();
    program_registers();
    traffic_and_check(60);
    env.cfg.seq_cfg.sr_req = '1;
    write_power();
    wait_power(2, "self-refresh entry");
    expect_device_power(tmc_tb_ddr5_device::POWER_SELF_REFRESH, "self-refresh entry");
    wait_cycles(3 * int'(env.cfg.tim.t_refi / 8));
    env.cfg.seq_cfg.sr_req = '0;
    write_power();
    wait_power(0, "self-refresh exit");
    traffic_and_check(60);
    for (int i = 0; i < pool.size(); i++)
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, pool[i] << 6, 1, 5, AXI_BURST_INCR));
  endtask

  // The checkers change sets when the PHY acknowledges the clock change.
  task speed_change(tmc_timing_t next);
    env.cfg.shadow_tim = next;
    write_timing_set(STIM_BASE, next, 0);
    foreach (env.phys[sc]) env.phys[sc].expect_program(speed_program, 0, 1);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_SPEED_CHANGE_LSB);
    wait_sequencer("speed change", 200000);
    if (env.cfg.tim != next) tmc_tb_log::fail("speed change ended without a clock change");
  endtask

  task load_speed_program();
    env.cfg.seq_cfg.speed_entry = 6'd16;
    speed_program.delete();
    speed_program.push_back(tmc_tb_config::instruction(SEQ_MRW, 8'd0, 8'h10));
    speed_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h05));
    speed_program.push_back(tmc_tb_config::instruction(SEQ_WAIT, 8'd0, 8'd0, 480));
    speed_program.push_back(tmc_tb_config::instruction(SEQ_MPC, 8'd0, 8'h04));
    speed_program.push_back(tmc_tb_config::instruction(SEQ_END, 8'd0, 8'd0));
    foreach (speed_program[i])
      speed_program[i].rank_mask &= env.cfg.ranks == 2 ? 2'b11 : 2'b01;
    load_program(speed_program, 16);
  endtask

  // From the timing file's bin to the shadow file's and back, with traffic queued throughout
  task test_speed_change();
    tmc_timing_t first = env.cfg.tim;
    tmc_timing_t second = env.cfg.shadow_tim;
    if (first == second) tmc_tb_log::fail("speed_change needs +shadow_timing with another bin");
    env.cfg.seq_cfg.speed_entry = 6'd16;
    wait_reset_release();
    program_registers();
    load_speed_program();
    backpressure(90, 90, 5);
    random_traffic(150, 66, 0, 1);
    wait_cycles(800);
    speed_change(second);
    random_traffic(150, 66, 0, 1);
    wait_cycles(800);
    speed_change(first);
    random_traffic(100, 66, 0, 1);
    wait_idle();
    report_refresh({"speed_change_", speed()});
  endtask

  // tRP, tRAS, tRC, tFAW, tRFC, tRFM, tREFI and tABO change under traffic, latencies stay.
  task test_shadow_apply();
    tmc_timing_t first = env.cfg.tim;
    tmc_timing_t second = env.cfg.tim;
    second.t_rp   = first.t_rp + 10;
    second.t_ras  = first.t_ras + 6;
    second.t_rc   = first.t_rc + 16;
    second.t_faw  = first.t_faw + 8;
    second.t_rfc  = first.t_rfc + 40;
    second.t_rfm  = first.t_rfm + 40;
    second.t_refi = first.t_refi - 400;
    second.t_abo  = first.t_abo - 32;
    wait_reset_release();
    program_registers();
    backpressure(90, 90, 5);
    random_traffic(150, 66, 0, 1);
    wait_cycles(600);
    write_timing_set(STIM_BASE, second, 0);
    env.cfg.shadow_tim = second;
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_SHADOW_APPLY_LSB);
    wait_sequencer("shadow apply", 200000);
    random_traffic(150, 66, 0, 1);
    wait_idle();
  endtask

  // traffic to rank 0 only, so rank 1 idles into power-down while Alerts arrive
  task test_alert_power_down();
    if (env.cfg.ranks != 2) tmc_tb_log::fail("alert_power_down needs two ranks");
    prac_on(1);
    if (!$test$plusargs("random_alert")) env.cfg.random_alert = 2000;
    env.cfg.seq_cfg.pd_en   = 1;
    env.cfg.seq_cfg.pd_idle = 16'd32;
    wait_reset_release();
    program_registers();
    backpressure(100, 100);
    for (int n = 0; n < 1200; n++) begin
      longint line;
      do line = random_line(); while (env.cfg.decode(line).addr.rank != 0);
      send(n % NUM_PORTS, make($urandom_range(0, 2) == 0, n % NUM_PORTS, line << 6, 1, 5,
                              AXI_BURST_INCR));
    end
    wait_idle();
    wait_obligations();
    report_abo({"power_down_", speed()});
    require_case("Alerts with a rank in power-down", sum_counter("power_down"));
  endtask

  // written lines, each then made bad in the DRAM
  // Every damaged line of a test is a line of its own. A line drawn twice would get its second
  // write queued while the first one's copy in the device is damaged, and that write would then
  // land over the error.
  task damaged_lines(int count, bit uncorrectable, ref longint lines[$]);
    lines.delete();
    for (int i = 0; i < count; i++) begin
      longint line;
      do line = random_line() % 4096; while (damage_drawn.exists(line));
      damage_drawn[line] = 1;
      lines.push_back(line);
      send(i % NUM_PORTS, make(1, i % NUM_PORTS, lines[i] << 6, 1, 5, AXI_BURST_INCR));
    end
    wait_idle();
    foreach (lines[i]) damage(lines[i], uncorrectable, i);
  endtask

  // The error goes onto a clean encoding of what the line decodes to now, so its decode is
  // known by construction and an earlier error on another device cannot spoil it. A device
  // (x4) or one symbol (x8) is correctable, and a symbol pair with S1 = 0 in every codeword is
  // not.
  task damage(longint line, bit uncorrectable, int seed);
    dram_loc_t      loc = env.cfg.decode(line);
    dram_key_t      key = tmc_tb_config::key_of(loc.addr);
    longint         start = env.cycle;
    burst_t         stored;
    burst_t         clean;
    burst_t         error;
    line_data_t     data;
    line_data_t     decoded;
    tb_ecc_result_e result;
    while (!env.phys[loc.sc].holds(key)) begin
      @(env.tick);
      if (env.cycle - start > 50000) tmc_tb_log::fail($sformatf("line %0h never written", line));
    end
    stored = env.phys[loc.sc].stored(key);
    result = env.ecc.decode(stored, env.cfg.dev_x8, data);
    if (!uncorrectable && !(result inside {ECC_RESULT_CLEAN, ECC_RESULT_CORRECTED}))
      tmc_tb_log::fail($sformatf("line %0h is %s before a correctable error goes on it", line,
                                 result.name()));
    if (uncorrectable) data = env.ecc.data_of(stored, env.cfg.dev_x8);
    clean = env.ecc.encode_line(data, env.cfg.dev_x8, 1);
    if (uncorrectable) error = env.ecc.pair_error(env.cfg.dev_x8);
    else error = env.ecc.device_error(env.cfg.dev_x8, seed % 10, seed);

    // the testbench decoder must agree with the construction
    result = env.ecc.decode(clean ^ error, env.cfg.dev_x8, decoded);
    if (result != (uncorrectable ? ECC_RESULT_UNCORRECTABLE : ECC_RESULT_CORRECTED) ||
        (!uncorrectable && decoded != data))
      tmc_tb_log::fail($sformatf("injected error on line %0h decodes as %s", line, result.name()));
    env.phys[loc.sc].inject(key, stored ^ clean ^ error);
    if (uncorrectable) begin
      env.model.uncorrectable[line]            = 1;
      env.scoreboard.poison_lines[loc.sc][key] = 1;
    end
  endtask

  function void scrub_range(longint first, longint last, int interval);
    env.cfg.ras_cfg.scrub_en       = 1;
    env.cfg.ras_cfg.scrub_start    = LINE_ADDR_W'(first);
    env.cfg.ras_cfg.scrub_end      = LINE_ADDR_W'(last);
    env.cfg.ras_cfg.scrub_interval = 24'(interval);
  endfunction

  task ras_counts(int sc, output int ce, output int ue);
    bit [31:0] data;
    apb_read(RAS_COUNT_OFFSET + 12'(RAS_COUNT_STRIDE * sc), data);
    ce = int'(data[RAS_COUNT_CE_LSB+:RAS_COUNT_CE_W]);
    ue = int'(data[RAS_COUNT_UE_LSB+:RAS_COUNT_UE_W]);
  endtask

  // Demand reads of an uncorrectable line while the scrubber reads it: SLVERR, a UE logged,
  // and no write-back
  task test_scrub_ue_pending();
    longint    lines[$];
    int        ce;
    int        ue;
    int        total = 0;
    bit [31:0] raw;
    wait_reset_release();
    program_registers();
    damaged_lines(4, 1, lines);
    scrub_range(lines[0], lines[0], 40);
    write_ras();

    // The scrubber logs the line first, so the first error record is a scrub read's, and the
    // demand reads then race its later passes.
    for (longint start = env.cycle; total == 0; ) begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        ras_counts(sc, ce, ue);
        total += ue;
      end
      if (total == 0 && env.cycle - start > 20000)
        tmc_tb_log::fail("the scrubber logged no UE on the damaged line");
    end
    total = 0;

    for (int n = 0; n < 60; n++) begin
      send(n % NUM_PORTS, make(0, n % NUM_PORTS, lines[0] << 6, 1, 5, AXI_BURST_INCR));
      wait_cycles($urandom_range(5, 40));
    end
    wait_idle();
    env.cfg.ras_cfg.scrub_en = 0;
    write_ras();
    for (int sc = 0; sc < NUM_SC; sc++) begin
      ras_counts(sc, ce, ue);
      total += ue;
    end
    apb_read(IRQ_RAW_OFFSET, raw);
    $display("METRIC scrub_ue_logged %0d", total);
    if (total <= 60) tmc_tb_log::fail($sformatf("%0d UE logged for 60 demand reads and the scrubber",
                                                total));
    if (raw[IRQ_RAW_UE_LSB+:2] == 0) tmc_tb_log::fail("no UE interrupt");
    send(0, make(0, 0, lines[0] << 6, 1, 5, AXI_BURST_INCR));
  endtask

  // Correctable lines scrubbed while hosts write them: the host data must survive.
  task test_scrub_race();
    longint lines[$];
    wait_reset_release();
    program_registers();
    damaged_lines(16, 0, lines);
    lines.sort();
    scrub_range(lines[0], lines[lines.size()-1], 8);
    write_ras();
    backpressure(90, 90);
    for (int n = 0; n < 400; n++) begin
      longint line = lines[$urandom_range(0, lines.size() - 1)];
      if ($urandom_range(0, 2) == 0) begin
        send(n % NUM_PORTS, make(1, n % NUM_PORTS, line << 6, 1, 5, AXI_BURST_INCR));
        damage_later(line, n);
      end else send(n % NUM_PORTS, make(0, n % NUM_PORTS, line << 6, 1, 5, AXI_BURST_INCR));
      wait_cycles($urandom_range(0, 12));
    end
    wait_idle();
    env.cfg.ras_cfg.scrub_en = 0;
    write_ras();
    foreach (lines[i]) send(i % NUM_PORTS, make(0, i % NUM_PORTS, lines[i] << 6, 1, 5,
                                                 AXI_BURST_INCR));
  endtask

  // A partial write over an uncorrectable line writes it poisoned, and the scrubber then finds
  // the poison: POISON records from scrub reads, counted as UE, and no write-back.
  task test_scrub_poison();
    longint         bad[$];
    bit     [31:0]  info;
    int             ce;
    int             ue;
    int             device;
    longint         start;
    dram_loc_t      loc;
    dram_key_t      key;
    wait_reset_release();
    program_registers();
    damaged_lines(1, 1, bad);
    loc = env.cfg.decode(bad[0]);
    key = tmc_tb_config::key_of(loc.addr);
    send(0, make(1, 0, (bad[0] << 6) + 8, 0, 3, AXI_BURST_INCR));
    wait_idle();

    // the merged line reaches the DRAM with the poison pair
    start = env.cycle;
    while (env.ecc.classify(env.phys[loc.sc].stored(key), env.cfg.dev_x8, device) !=
           ECC_RESULT_POISON) begin
      @(env.tick);
      if (env.cycle - start > 20000)
        tmc_tb_log::fail($sformatf("line %0h was never written poisoned", bad[0]));
    end

    // the fill read of the partial write was logged, so the log starts again here
    apb_write(RAS_CLEAR_OFFSET, 32'h3);
    scrub_range(bad[0], bad[0], 40);
    write_ras();
    wait_cycles(600);
    env.cfg.ras_cfg.scrub_en = 0;
    write_ras();
    wait_idle();
    ras_counts(loc.sc, ce, ue);
    if (ce != 0 || ue == 0)
      tmc_tb_log::fail($sformatf("scrubbing a poisoned line logged %0d CE and %0d UE", ce, ue));
    apb_read(RAS_FIRST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * loc.sc), info);
    expect_poison_record(info, "first");
    apb_read(RAS_LAST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * loc.sc), info);
    expect_poison_record(info, "last");
    if (env.ecc.classify(env.phys[loc.sc].stored(key), env.cfg.dev_x8, device) != ECC_RESULT_POISON)
      tmc_tb_log::fail($sformatf("line %0h is no longer poisoned after the scrub", bad[0]));

    // a host read still fails, and a full write makes the line good again
    send(1, make(0, 1, bad[0] << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    send(2, make(1, 2, bad[0] << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    send(3, make(0, 3, bad[0] << 6, 1, 5, AXI_BURST_INCR));
  endtask

  // a poisoned line is logged with codeword 0, syndrome 0xF40D and no device
  function void expect_poison_record(bit [31:0] info, string which);
    if (!info[RAS_FIRST_INFO_VALID_LSB] || !info[RAS_FIRST_INFO_SCRUB_LSB] ||
        info[RAS_FIRST_INFO_KIND_LSB+:RAS_FIRST_INFO_KIND_W] != 3'd3 ||
        info[RAS_FIRST_INFO_CODEWORD_LSB+:RAS_FIRST_INFO_CODEWORD_W] != 3'd0 ||
        info[RAS_FIRST_INFO_DEVICE_LSB+:RAS_FIRST_INFO_DEVICE_W] != 4'hF ||
        info[RAS_FIRST_INFO_SYNDROME_LSB+:RAS_FIRST_INFO_SYNDROME_W] != 16'hF40D)
      tmc_tb_log::fail($sformatf("%s record after scrubbing a poisoned line reads %08h", which,
                                 info));
  endfunction

  // Only lines already in the DRAM can be damaged, the others are left alone.
  task damage_later(longint line, int seed);
    dram_loc_t loc = env.cfg.decode(line);
    if (seed % 4 == 0 && env.phys[loc.sc].holds(tmc_tb_config::key_of(loc.addr)))
      damage(line, 0, seed);
  endtask

  // CE and UE counts, first and last records and interrupts, x4 or x8 after the timing file
  task test_ras_log();
    longint    good[$];
    longint    bad[$];
    bit [31:0] info;
    bit [31:0] raw;
    int        ce[NUM_SC];
    int        ue[NUM_SC];
    int        want_ce[NUM_SC];
    int        want_ue[NUM_SC];
    env.cfg.ras_cfg.ce_threshold = 16'd3;
    wait_reset_release();
    program_registers();
    foreach (want_ce[sc]) begin
      want_ce[sc] = 0;
      want_ue[sc] = 0;
    end
    damaged_lines(6, 0, good);
    damaged_lines(3, 1, bad);
    foreach (good[i]) begin
      dram_loc_t loc = env.cfg.decode(good[i]);
      send(0, make(0, 0, good[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      want_ce[loc.sc] += 1;
    end
    foreach (bad[i]) begin
      dram_loc_t loc = env.cfg.decode(bad[i]);
      send(1, make(0, 1, bad[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      want_ue[loc.sc] += 1;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      ras_counts(sc, ce[sc], ue[sc]);
      if (ce[sc] != want_ce[sc] || ue[sc] != want_ue[sc])
        tmc_tb_log::fail($sformatf("subchannel %0d logged %0d CE and %0d UE, expected %0d and %0d",
                                   sc, ce[sc], ue[sc], want_ce[sc], want_ue[sc]));
    end
    begin
      dram_loc_t loc = env.cfg.decode(good[0]);
      apb_read(RAS_FIRST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * loc.sc), info);
      if (!info[RAS_FIRST_INFO_VALID_LSB] || info[RAS_FIRST_INFO_KIND_LSB+:3] != 3'd1 ||
          info[RAS_FIRST_INFO_SCRUB_LSB])
        tmc_tb_log::fail($sformatf("first record of subchannel %0d reads %08h", loc.sc, info));
      if (!env.cfg.dev_x8 && info[RAS_FIRST_INFO_DEVICE_LSB+:4] != 4'd0)
        tmc_tb_log::fail($sformatf("first CE names device %0d, device 0 was damaged",
                                   info[RAS_FIRST_INFO_DEVICE_LSB+:4]));
      apb_read(RAS_FIRST_ADDR_OFFSET + 12'(RAS_FIRST_ADDR_STRIDE * loc.sc), info);
      if (info[RAS_FIRST_ADDR_ROW_LSB+:RAS_FIRST_ADDR_ROW_W] != loc.addr.row ||
          info[RAS_FIRST_ADDR_COL_LSB+:RAS_FIRST_ADDR_COL_W] != loc.addr.col ||
          info[RAS_FIRST_ADDR_BG_LSB+:3] != loc.addr.bg || info[RAS_FIRST_ADDR_BA_LSB+:2] != loc.addr.ba)
        tmc_tb_log::fail($sformatf("first record address %08h, line %0h", info, good[0]));
    end
    begin
      dram_loc_t loc = env.cfg.decode(bad[bad.size()-1]);
      apb_read(RAS_LAST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * loc.sc), info);
      if (!info[RAS_FIRST_INFO_VALID_LSB] || info[RAS_FIRST_INFO_KIND_LSB+:3] != 3'd2)
        tmc_tb_log::fail($sformatf("last record of subchannel %0d reads %08h", loc.sc, info));
    end
    apb_read(IRQ_RAW_OFFSET, raw);
    if (raw[IRQ_RAW_UE_LSB+:2] == 0) tmc_tb_log::fail("no UE interrupt");
    if ((want_ce[0] >= 3 || want_ce[1] >= 3) && raw[IRQ_RAW_CE_OVER_LSB+:2] == 0)
      tmc_tb_log::fail("no CE-over interrupt");
  endtask

  // RAS_CLEAR between CE reads: the next reads see zero counts and empty records, and the counts
  // and the CE threshold start again from the clear
  task test_ras_clear();
    longint    good[$];
    longint    bad[$];
    bit [31:0] info;
    bit [31:0] raw;
    int        ce;
    int        ue;
    int        want_ce[NUM_SC];
    dram_loc_t loc;
    env.cfg.ras_cfg.ce_threshold = 16'd2;
    wait_reset_release();
    program_registers();
    damaged_lines(8, 0, good);
    damaged_lines(1, 1, bad);
    for (int i = 0; i < 4; i++) begin
      send(0, make(0, 0, good[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
    end

    apb_write(RAS_CLEAR_OFFSET, 32'h3);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      ras_counts(sc, ce, ue);
      if (ce != 0 || ue != 0)
        tmc_tb_log::fail($sformatf("subchannel %0d reads %0d CE and %0d UE after the clear", sc, ce,
                                   ue));
      apb_read(RAS_FIRST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * sc), info);
      if (info != 0) tmc_tb_log::fail($sformatf("first record %08h after the clear", info));
      apb_read(RAS_LAST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * sc), info);
      if (info != 0) tmc_tb_log::fail($sformatf("last record %08h after the clear", info));
    end
    apb_write(IRQ_RAW_OFFSET, 32'h3 << IRQ_RAW_CE_OVER_LSB);

    foreach (want_ce[sc]) want_ce[sc] = 0;
    for (int i = 4; i < 8; i++) begin
      loc = env.cfg.decode(good[i]);
      send(0, make(0, 0, good[i] << 6, 1, 5, AXI_BURST_INCR));
      wait_idle();
      want_ce[loc.sc]++;
    end
    apb_read(IRQ_RAW_OFFSET, raw);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      ras_counts(sc, ce, ue);
      if (ce != want_ce[sc] || ue != 0)
        tmc_tb_log::fail($sformatf("subchannel %0d logged %0d CE and %0d UE since the clear, expected %0d and 0",
                                   sc, ce, ue, want_ce[sc]));
      if (raw[IRQ_RAW_CE_OVER_LSB+sc] != (want_ce[sc] >= 2))
        tmc_tb_log::fail($sformatf("CE-over of subchannel %0d is %0d after %0d CE since the clear",
                                   sc, raw[IRQ_RAW_CE_OVER_LSB+sc], want_ce[sc]));
    end

    // a UE after the clear is the last record
    loc = env.cfg.decode(bad[0]);
    send(1, make(0, 1, bad[0] << 6, 1, 5, AXI_BURST_INCR));
    wait_idle();
    ras_counts(loc.sc, ce, ue);
    if (ue != 1) tmc_tb_log::fail($sformatf("%0d UE logged since the clear, expected 1", ue));
    apb_read(RAS_LAST_INFO_OFFSET + 12'(RAS_FIRST_INFO_STRIDE * loc.sc), info);
    if (!info[RAS_FIRST_INFO_VALID_LSB] || info[RAS_FIRST_INFO_KIND_LSB+:3] != 3'd2)
      tmc_tb_log::fail($sformatf("last record of subchannel %0d reads %08h", loc.sc, info));
  endtask

  // Reset in mid-traffic with the scrubber running, then again in the middle of the cold
  // start, each followed by APB and AXI in the first cycle after reset.
  task test_reset_sequencer();
    tmc_tb_apb_op  first;
    tmc_tb_axi_txn read;
    env.cfg.ras_cfg.ce_threshold = 16'd0;
    scrub_range(0, 4095, 50);
    wait_reset_release();
    program_registers();
    backpressure(70, 70);
    random_traffic(150, 66, 0, 1);
    wait_cycles(1500 + $urandom_range(0, 500));
    reset_with_access();
    apb_write(DRAM_RESET_OFFSET, 32'h3);
    load_program(env.cfg.cold_program, 0);
    foreach (env.phys[sc]) env.phys[sc].expect_program(env.cfg.cold_program, 0);
    apb_write(SEQ_CMD_OFFSET, 32'(1) << SEQ_CMD_COLD_START_LSB);
    wait_cycles(200);
    reset_with_access();
    program_registers();
    random_traffic(150, 66, 0, 1);
    wait_idle();
    env.cfg.ras_cfg.scrub_en = 0;
    write_ras();
    for (int i = 0; i < pool.size(); i++)
      send(i % NUM_PORTS, make(0, i % NUM_PORTS, pool[i] << 6, 1, 5, AXI_BURST_INCR));
  endtask

  task reset_with_access();
    tmc_tb_apb_op  first = new(0, SEQ_STATUS_OFFSET, 0);
    tmc_tb_axi_txn read = make(0, 1, 0, 0, 5, AXI_BURST_INCR, 0, 2);
    env.start_reset(4);
    wait_cycles(2);
    env.apb.queue.push_back(first);
    send(1, read);
    wait_reset_release();
    while (!first.done) @(env.tick);
    if (first.t_done != env.reset_release || first.rdata != REG_RESET[IDX_SEQ_STATUS])
      tmc_tb_log::fail($sformatf("APB after reset: done %0d (release %0d) data %08h",
                                 first.t_done, env.reset_release, first.rdata));
    if (read.t_request != env.reset_release)
      tmc_tb_log::fail("AR not driven in the first cycle after reset");
  endtask
endclass
