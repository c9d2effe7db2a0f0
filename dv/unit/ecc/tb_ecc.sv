// Unit testbench of the ECC encoder and decoder
module tb_ecc;

  import tmc_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_GAP_CYCLES = 1000;
  localparam int NUM_DEV_X4 = 10;
  localparam int NUM_DEV_X8 = 5;
  localparam logic [3:0] DEV_NONE = 4'hF;

  typedef logic [NUM_CW-1:0][7:0][7:0] line_syms_t;

  // expected decoder result; the random loop leaves some fields open
  typedef struct {
    tmc_tag_t             tag;
    tmc_daddr_t           addr;
    logic [LINE_W-1:0]    data;
    logic                 check_data;
    tmc_ecc_status_e      status;
    logic                 ue_or_ce;
    logic [3:0]           device;
    logic                 check_device;
    int                   first_cw;
    logic                 any_error;
    logic                 check_first_cw;
    logic [NUM_CW*16-1:0] syndrome;
    logic                 check_syndrome;
    string                name;
  } dec_expect_t;

  typedef struct {
    logic [BURST_W-1:0] burst;
    string              name;
  } enc_expect_t;

  // one random encode-corrupt-decode case, waiting for its encoded burst
  typedef struct {
    logic [LINE_W-1:0] line;
    logic              x8;
    logic              ecc_en;
    logic              poison;
    logic              fenced;
    int                kind;
    int                num_errors;
    int                err_cw[8];
    int                err_sym[8];
    logic [7:0]        err_value[8];
  } rand_case_t;

  typedef enum int {
    KIND_NONE,
    KIND_SINGLE,
    KIND_DEVICE,
    KIND_TWO_DEVICES,
    KIND_DOUBLE,
    KIND_CHECK_ONLY
  } kind_e;

  logic                                clk;
  logic                                rst_n;

  // encoder
  tmc_cfg_t                            enc_cfg;
  logic                                enc_in_valid;
  logic            [ LINE_W-1:0]       enc_in_data;
  logic                                enc_in_poison;
  logic                                enc_out_valid;
  logic            [BURST_W-1:0]       enc_out_burst;

  // decoder
  tmc_cfg_t                            dec_cfg;
  logic                                dec_in_valid;
  tmc_tag_t                            dec_in_tag;
  tmc_daddr_t                          dec_in_addr;
  logic            [BURST_W-1:0]       dec_in_burst;
  logic                                dec_in_fenced;
  logic                                dec_hint_valid;
  tmc_tag_t                            dec_hint_tag;
  logic                                dec_out_valid;
  tmc_tag_t                            dec_out_tag;
  tmc_daddr_t                          dec_out_addr;
  logic            [ LINE_W-1:0]       dec_out_data;
  tmc_ecc_status_e                     dec_out_status;
  logic            [        2:0]       dec_out_codeword;
  logic            [       15:0]       dec_out_syndrome;
  logic            [        3:0]       dec_out_device;

  enc_expect_t                         enc_queue        [$];
  dec_expect_t                         dec_queue        [$];
  tmc_tag_t                            hint_queue       [$];
  rand_case_t                          case_queue       [$];

  int                                  errors;
  int                                  enc_checked;
  int                                  dec_checked;
  int                                  status_count     [5];
  longint                              cycle;
  int unsigned                         next_tag;
  string                               test_name;
  string                               vec_dir;

  tmc_ecc_enc u_enc (
    .clk     (clk),
    .rst_n   (rst_n),
    .i_cfg   (enc_cfg),
    .i_valid (enc_in_valid),
    .i_data  (enc_in_data),
    .i_poison(enc_in_poison),
    .o_valid (enc_out_valid),
    .o_burst (enc_out_burst)
  );

  tmc_ecc_dec u_dec (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_cfg       (dec_cfg),
    .i_valid     (dec_in_valid),
    .i_tag       (dec_in_tag),
    .i_addr      (dec_in_addr),
    .i_burst     (dec_in_burst),
    .i_fenced    (dec_in_fenced),
    .o_hint_valid(dec_hint_valid),
    .o_hint_tag  (dec_hint_tag),
    .o_valid     (dec_out_valid),
    .o_tag       (dec_out_tag),
    .o_addr      (dec_out_addr),
    .o_data      (dec_out_data),
    .o_status    (dec_out_status),
    .o_codeword  (dec_out_codeword),
    .o_syndrome  (dec_out_syndrome),
    .o_device    (dec_out_device)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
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

  // layout of the contract, written independently of the RTL package
  function automatic logic [7:0] get_sym(logic [BURST_W-1:0] burst, logic x8, int k, int s);
    if (x8) return burst[(2*k+s%2)*UI_W+8*(s/2)+:8];
    return {burst[(2*k+1)*UI_W+4*s+:4], burst[2*k*UI_W+4*s+:4]};
  endfunction

  function automatic logic [BURST_W-1:0] xor_sym(logic [BURST_W-1:0] burst, logic x8, int k, int s,
                                                 logic [7:0] value);
    if (x8) begin
      burst[(2*k+s%2)*UI_W+8*(s/2)+:8] ^= value;
    end else begin
      burst[2*k*UI_W+4*s+:4] ^= value[3:0];
      burst[(2*k+1)*UI_W+4*s+:4] ^= value[7:4];
    end
    return burst;
  endfunction

  function automatic logic [LINE_W-1:0] raw_line(logic [BURST_W-1:0] burst, logic x8);
    logic [LINE_W-1:0] line;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int s = 0; s < 8; s++) line[(8*k+s)*8+:8] = get_sym(burst, x8, k, s);
    end
    return line;
  endfunction

  function automatic tmc_tag_t new_tag();
    tmc_tag_t tag;
    tag      = tmc_tag_t'(next_tag);
    next_tag = next_tag + 1;
    return tag;
  endfunction

  function automatic tmc_cfg_t mode_cfg(logic x8, logic ecc_en);
    tmc_cfg_t cfg;
    cfg        = '0;
    cfg.dev_x8 = x8;
    cfg.ecc_en = ecc_en;
    return cfg;
  endfunction

  function automatic dec_expect_t open_expect(string name);
    dec_expect_t exp;
    exp.data           = '0;
    exp.check_data     = 1'b0;
    exp.status         = ECC_OK;
    exp.ue_or_ce       = 1'b0;
    exp.device         = '0;
    exp.check_device   = 1'b0;
    exp.first_cw       = 0;
    exp.any_error      = 1'b0;
    exp.check_first_cw = 1'b0;
    exp.syndrome       = '0;
    exp.check_syndrome = 1'b0;
    exp.name           = name;
    return exp;
  endfunction

  // drivers, called at the falling edge
  task automatic drive_dec(logic [BURST_W-1:0] burst, logic x8, logic ecc_en, logic fenced,
                           dec_expect_t exp);
    exp.tag       = new_tag();
    exp.addr      = tmc_daddr_t'({$urandom, $urandom});
    dec_cfg       = mode_cfg(x8, ecc_en);
    dec_in_valid  = 1'b1;
    dec_in_tag    = exp.tag;
    dec_in_addr   = exp.addr;
    dec_in_burst  = burst;
    dec_in_fenced = fenced;
    dec_queue.push_back(exp);
    hint_queue.push_back(exp.tag);
  endtask

  task automatic drive_fenced();
    dec_expect_t exp;
    exp                = open_expect("fenced");
    exp.status         = ECC_FENCED;
    exp.check_data     = 1'b1;
    exp.check_device   = 1'b1;
    exp.check_syndrome = 1'b1;
    drive_dec({BURST_W{1'b1}} ^ {$urandom, $urandom}, $urandom_range(1), 1'b1, 1'b1, exp);
  endtask

  task automatic idle_inputs();
    enc_in_valid  = 1'b0;
    enc_in_data   = {16{$urandom}};
    enc_in_poison = $urandom_range(1);
    dec_in_valid  = 1'b0;
    dec_in_tag    = tmc_tag_t'($urandom);
    dec_in_addr   = tmc_daddr_t'({$urandom, $urandom});
    dec_in_burst  = {20{$urandom}};
    dec_in_fenced = $urandom_range(1);
  endtask

  // Idle cycles before the next input, drawn until a draw ends the gap, with a fenced read now
  // and then. A gap that runs past its bound fails the test rather than waiting for the
  // watchdog.
  task automatic idle_gap(int gap_pct, int fence_pct);
    int cycles;
    cycles = 0;
    while ($urandom_range(99) < gap_pct) begin
      cycles++;
      if (cycles > MAX_GAP_CYCLES) begin
        fail($sformatf("gap of %0d%% still open after %0d idle cycles", gap_pct, MAX_GAP_CYCLES));
      end
      @(negedge clk);
      idle_inputs();
      if (fence_pct > 0) begin
        if ($urandom_range(99) < fence_pct) drive_fenced();
      end
    end
  endtask

  // monitors
  always @(negedge clk) begin
    if (rst_n && enc_out_valid) begin
      if (enc_queue.size() != 0) begin
        enc_expect_t exp;
        exp = enc_queue.pop_front();
        if (enc_out_burst !== exp.burst) begin
          mismatch($sformatf("encode %s: got %h expected %h", exp.name, enc_out_burst, exp.burst));
        end
        enc_checked++;
      end else if (case_queue.size() != 0) begin
        loop_back(case_queue.pop_front());
      end else begin
        mismatch("unexpected encoder output");
      end
    end

    if (rst_n && dec_hint_valid) begin
      if (hint_queue.size() == 0) mismatch("unexpected decoder hint");
      else if (dec_hint_tag !== hint_queue.pop_front()) mismatch("hint tag out of order");
    end

    if (rst_n && dec_out_valid) begin
      if (dec_queue.size() == 0) mismatch("unexpected decoder output");
      else check_dec(dec_queue.pop_front());
    end
  end

  // the log gets the lowest codeword with a nonzero syndrome pair, and that pair
  function automatic int first_nonzero(logic [NUM_CW*16-1:0] syndromes);
    for (int k = 0; k < NUM_CW; k++) if (syndromes[16*k+:16] != '0) return k;
    return 0;
  endfunction

  task automatic check_dec(dec_expect_t exp);
    int first;
    dec_checked++;
    status_count[dec_out_status]++;

    if (dec_out_tag !== exp.tag)
      mismatch($sformatf("%s: tag %h expected %h", exp.name, dec_out_tag, exp.tag));
    if (dec_out_addr !== exp.addr)
      mismatch($sformatf("%s: address %h expected %h", exp.name, dec_out_addr, exp.addr));
    if (exp.ue_or_ce) begin
      if (!(dec_out_status inside {ECC_UE, ECC_CE})) begin
        mismatch($sformatf("%s: status %s expected UE or CE", exp.name, dec_out_status.name()));
      end
      if (dec_out_status == ECC_UE && dec_out_data !== exp.data) begin
        mismatch($sformatf("%s: UE data not passed through", exp.name));
      end
    end else if (dec_out_status !== exp.status) begin
      mismatch($sformatf(
               "%s: status %s expected %s", exp.name, dec_out_status.name(), exp.status.name()));
    end
    if (exp.check_data && dec_out_data !== exp.data) begin
      mismatch($sformatf("%s: data %h expected %h", exp.name, dec_out_data, exp.data));
    end
    if (exp.check_device && dec_out_device !== exp.device) begin
      mismatch($sformatf("%s: device %0d expected %0d", exp.name, dec_out_device, exp.device));
    end
    if (exp.check_first_cw) begin
      if (dec_out_codeword !== 3'(exp.first_cw)) begin
        mismatch($sformatf("%s: codeword %0d expected %0d", exp.name, dec_out_codeword, exp.first_cw
                 ));
      end
      if ((dec_out_syndrome != '0) !== exp.any_error) begin
        mismatch($sformatf("%s: syndrome %h, errors %0d", exp.name, dec_out_syndrome, exp.any_error
                 ));
      end
    end
    if (exp.check_syndrome) begin
      first = first_nonzero(exp.syndrome);
      if (dec_out_codeword !== 3'(first) || dec_out_syndrome !== exp.syndrome[16*first+:16]) begin
        mismatch($sformatf("%s: codeword %0d syndrome %h expected %0d %h", exp.name,
                           dec_out_codeword, dec_out_syndrome, first, exp.syndrome[16*first+:16]));
      end
    end
  endtask

  // vector files
  task automatic run_enc_vectors(int gap_pct);
    int                       fd;
    string                    text;
    logic        [       3:0] mode;
    logic        [       3:0] poison;
    logic        [LINE_W-1:0] line;
    enc_expect_t              exp;
    int                       count;
    fd = $fopen({vec_dir, "/ecc_enc.hex"}, "r");
    if (fd == 0) fail("cannot open ecc_enc.hex");
    while ($fgets(
      text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h %h %h", mode, poison, line, exp.burst) != 4)
        fail({"bad line ", text});
      exp.name = $sformatf("vector %0d", count++);
      idle_gap(gap_pct, 0);
      @(negedge clk);
      idle_inputs();
      enc_cfg       = mode_cfg(mode[0], mode[1]);
      enc_in_valid  = 1'b1;
      enc_in_data   = line;
      enc_in_poison = poison[0];
      enc_queue.push_back(exp);
    end
    $fclose(fd);
    if (count < 100) fail("too few encode vectors");
  endtask

  task automatic run_dec_vectors(int gap_pct, int fence_pct);
    int                        fd;
    string                     text;
    logic        [        3:0] mode;
    logic        [BURST_W-1:0] burst;
    logic        [        3:0] status;
    dec_expect_t               exp;
    int                        count;
    fd = $fopen({vec_dir, "/ecc_dec.hex"}, "r");
    if (fd == 0) fail("cannot open ecc_dec.hex");
    while ($fgets(
      text, fd
    ) != 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      exp = open_expect($sformatf("vector %0d", count++));
      if ($sscanf(
          text, "%h %h %h %h %h %h", mode, burst, exp.data, status, exp.device, exp.syndrome
        ) != 6) begin
        fail({"bad line ", text});
      end
      exp.status         = tmc_ecc_status_e'(status[2:0]);
      exp.check_data     = 1'b1;
      exp.check_device   = 1'b1;
      exp.check_syndrome = 1'b1;
      idle_gap(gap_pct, fence_pct);
      @(negedge clk);
      idle_inputs();
      drive_dec(burst, mode[0], mode[1], 1'b0, exp);
    end
    $fclose(fd);
    if (count < 500) fail("too few decode vectors");
  endtask

  // random encode, corrupt, decode
  function automatic rand_case_t random_case();
    rand_case_t rc;
    int         roll;
    int         devices;
    int         first;
    int         second;
    rc.line       = {16{$urandom}};
    rc.x8         = $urandom_range(1);
    rc.ecc_en     = $urandom_range(9) != 0;
    rc.poison     = $urandom_range(9) == 0;
    rc.fenced     = $urandom_range(19) == 0;
    rc.num_errors = 0;
    devices       = rc.x8 ? NUM_DEV_X8 : NUM_DEV_X4;
    roll          = $urandom_range(99);

    if (roll < 15) rc.kind = KIND_NONE;
    else if (roll < 45) rc.kind = KIND_SINGLE;
    else if (roll < 65) rc.kind = KIND_DEVICE;
    else if (roll < 80) rc.kind = KIND_TWO_DEVICES;
    else if (roll < 90) rc.kind = KIND_DOUBLE;
    else rc.kind = KIND_CHECK_ONLY;

    case (rc.kind)
      KIND_SINGLE: begin
        rc.num_errors = 1;
        rc.err_cw[0]  = $urandom_range(NUM_CW - 1);
        rc.err_sym[0] = $urandom_range(CW_SYMS - 1);
      end
      // x4: one device in every codeword; x8: one symbol in each of several codewords
      KIND_DEVICE: begin
        first = $urandom_range(CW_SYMS - 1);
        for (int k = 0; k < NUM_CW; k++) begin
          int roll;
          int symbol;
          roll   = $urandom_range(3);
          symbol = $urandom_range(CW_SYMS - 1);
          if (k == 0 || roll != 0) begin
            rc.err_cw[rc.num_errors]  = k;
            rc.err_sym[rc.num_errors] = rc.x8 ? symbol : first;
            rc.num_errors++;
          end
        end
      end
      // x4 only: two devices in different codewords
      KIND_TWO_DEVICES: begin
        first         = $urandom_range(NUM_CW - 1);
        second        = (first + 1 + $urandom_range(NUM_CW - 2)) % NUM_CW;
        rc.err_cw[0]  = first;
        rc.err_cw[1]  = second;
        rc.err_sym[0] = $urandom_range(CW_SYMS - 1);
        rc.err_sym[1] = (rc.err_sym[0] + 1 + $urandom_range(CW_SYMS - 2)) % CW_SYMS;
        rc.num_errors = 2;
        rc.x8         = 1'b0;
      end
      KIND_DOUBLE: begin
        rc.err_cw[0]  = $urandom_range(NUM_CW - 1);
        rc.err_cw[1]  = rc.err_cw[0];
        rc.err_sym[0] = $urandom_range(CW_SYMS - 1);
        rc.err_sym[1] = (rc.err_sym[0] + 1 + $urandom_range(CW_SYMS - 2)) % CW_SYMS;
        rc.num_errors = 2;
      end
      KIND_CHECK_ONLY: begin
        rc.err_cw[0]  = $urandom_range(NUM_CW - 1);
        rc.err_sym[0] = 8 + $urandom_range(1);
        rc.num_errors = 1;
      end
      default: ;
    endcase

    for (int e = 0; e < rc.num_errors; e++) begin
      rc.err_value[e] = 8'($urandom_range(255, 1));
      if ($urandom_range(3) == 0) rc.err_value[e] = 8'(1 << $urandom_range(7));
    end
    return rc;
  endfunction

  function automatic logic [3:0] device_of(logic x8, int sym);
    return x8 ? 4'(sym / 2) : 4'(sym);
  endfunction

  // takes the encoder's burst of a random case, corrupts it and sends it to the decoder
  task automatic loop_back(rand_case_t rc);
    logic        [BURST_W-1:0] burst;
    dec_expect_t               exp;
    int                        first_cw;
    burst = enc_out_burst;
    for (int e = 0; e < rc.num_errors; e++) begin
      burst = xor_sym(burst, rc.x8, rc.err_cw[e], rc.err_sym[e], rc.err_value[e]);
    end

    exp = open_expect(
      $sformatf("random kind %0d x8 %0d ecc %0d poison %0d", rc.kind, rc.x8, rc.ecc_en, rc.poison));
    exp.data = rc.line;
    exp.check_data = 1'b1;
    first_cw = NUM_CW;
    for (int e = 0; e < rc.num_errors; e++) if (rc.err_cw[e] < first_cw) first_cw = rc.err_cw[e];

    if (rc.fenced) begin
      exp.status         = ECC_FENCED;
      exp.data           = '0;
      exp.check_device   = 1'b1;
      exp.check_syndrome = 1'b1;
    end else if (!rc.ecc_en) begin
      exp.status         = ECC_OK;
      exp.data           = raw_line(burst, rc.x8);
      exp.check_device   = 1'b1;
      exp.check_syndrome = 1'b1;
    end else if (rc.poison) begin
      exp.status = rc.num_errors == 0 ? ECC_POISON : ECC_UE;
      exp.data   = raw_line(burst, rc.x8);
    end else begin
      exp.check_first_cw = 1'b1;
      exp.first_cw       = first_cw == NUM_CW ? 0 : first_cw;
      exp.any_error      = rc.num_errors != 0;
      case (rc.kind)
        KIND_NONE: exp.status = ECC_OK;
        KIND_TWO_DEVICES: begin
          exp.status = ECC_UE;
          exp.data = raw_line(burst, rc.x8);
          exp.device =
            device_of(rc.x8, rc.err_cw[0] < rc.err_cw[1] ? rc.err_sym[0] : rc.err_sym[1]);
          exp.check_device = 1'b1;
        end
        KIND_DOUBLE: begin
          exp.ue_or_ce   = 1'b1;
          exp.check_data = 1'b0;
          exp.data       = raw_line(burst, rc.x8);
        end
        default: begin
          exp.status = ECC_CE;
          for (int e = 0; e < rc.num_errors; e++) begin
            if (rc.err_cw[e] == first_cw) exp.device = device_of(rc.x8, rc.err_sym[e]);
          end
          exp.check_device = 1'b1;
        end
      endcase
    end
    if (rc.kind == KIND_NONE && rc.ecc_en && !rc.fenced && !rc.poison) begin
      exp.check_device = 1'b1;
      exp.device       = 0;
    end

    drive_dec(burst, rc.x8, rc.ecc_en, rc.fenced, exp);
  endtask

  task automatic start_case();
    rand_case_t rc;
    rc            = random_case();
    enc_cfg       = mode_cfg(rc.x8, rc.ecc_en);
    enc_in_valid  = 1'b1;
    enc_in_data   = rc.line;
    enc_in_poison = rc.poison;
    case_queue.push_back(rc);
  endtask

  task automatic run_random(int count, int gap_pct);
    for (int n = 0; n < count; n++) begin
      idle_gap(gap_pct, 0);
      @(negedge clk);
      idle_inputs();
      start_case();
    end
  endtask

  task automatic drain();
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      idle_inputs();
    end
    if (enc_queue.size() || dec_queue.size() || hint_queue.size() || case_queue.size()) begin
      fail($sformatf(
           "results missing: enc %0d dec %0d hint %0d cases %0d",
           enc_queue.size(),
           dec_queue.size(),
           hint_queue.size(),
           case_queue.size()
           ));
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) begin
      @(negedge clk);
      if (enc_out_valid || dec_hint_valid || dec_out_valid) fail("output valid in reset");
    end
    enc_queue.delete();
    dec_queue.delete();
    hint_queue.delete();
    case_queue.delete();
    rst_n = 1'b1;
  endtask

  // reset under traffic: nothing in flight may come out, and the first cycle after reset works
  task automatic run_reset(int rounds);
    for (int r = 0; r < rounds; r++) begin
      run_random($urandom_range(40, 5), 20);
      apply_reset($urandom_range(3, 1));
      start_case();
      drive_fenced();
      run_random(3, 0);
    end
  endtask

  initial begin
    int seed;
    int count;
    int gap_pct;
    errors   = 0;
    cycle    = 0;
    next_tag = 0;
    rst_n    = 1'b0;
    enc_cfg  = '0;
    dec_cfg  = '0;
    idle_inputs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = "dv/tests/cases/ecc";
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "vectors": begin
        run_enc_vectors(gap_pct);
        drain();
        run_dec_vectors(gap_pct, 30);
      end
      "random": run_random(count, gap_pct);
      "reset":  run_reset(count);
      default:  fail({"unknown test ", test_name});
    endcase
    drain();

    $display("checked %0d encodes and %0d decodes: ok %0d ce %0d ue %0d poison %0d fenced %0d",
             enc_checked, dec_checked, status_count[ECC_OK], status_count[ECC_CE],
             status_count[ECC_UE], status_count[ECC_POISON], status_count[ECC_FENCED]);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (dec_checked == 0) fail("nothing was decoded");
    $display("TEST PASSED");
    $finish;
  end

endmodule
