// DRAM address of every read through tmc_phy_if, against the rows opened by ACT
module tb_phy_if;

  import tmc_pkg::*;

  localparam int WATCHDOG_CYCLES = 500_000;

  typedef struct {
    tmc_tag_t                    tag;
    tmc_daddr_t                  addr;
    logic [NUM_UI-1:0][UI_W-1:0] data;
    longint                      due;
  } read_t;

  logic                                   clk;
  logic                                   rst_n;
  tmc_cfg_t                               cfg;
  tmc_timing_t                            tim;
  tmc_issue_t   [NUM_SLOTS-1:0]           issue;
  tmc_phy_cmd_t [NUM_SLOTS-1:0]           phy_cmd;
  logic         [   NUM_UI-1:0][UI_W-1:0] phy_wdata;
  logic         [   NUM_UI-1:0]           phy_wdata_en;
  logic         [   NUM_UI-1:0][UI_W-1:0] phy_rdata;
  logic         [   NUM_UI-1:0]           phy_rdata_valid;
  logic                                   rd_valid;
  tmc_tag_t                               rd_tag;
  tmc_daddr_t                             rd_addr;
  logic         [  BURST_W-1:0]           rd_burst;
  logic                                   rd_fenced;
  logic                                   alert;
  logic                                   fence;
  logic                                   timeout;
  logic                                   rdata_unexpected;

  // model
  logic         [    ROW_W-1:0]           open_row         [NUM_BANKS];
  longint                                 opened_at        [NUM_BANKS];
  read_t                                  in_flight        [        $];
  read_t                                  to_return        [        $];
  longint                                 cycle;
  longint                                 last_due;
  int                                     errors;
  int                                     checked;
  int                                     mrr_checked;

  // Digest of the slots and read data driven into the PHY interface. It is printed at the end,
  // so that the plain and the coverage build can be shown to run the same stimulus.
  int unsigned stimulus_digest = 32'h811c9dc5;

  function automatic void fold(logic [31:0] word);
    stimulus_digest = (stimulus_digest ^ word) * 32'd16777619;
  endfunction

  tmc_phy_if dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_cfg             (cfg),
    .i_tim             (tim),
    .i_issue           (issue),
    .i_wr_burst_valid  (1'b0),
    .i_wr_burst        ('0),
    .o_phy_cmd         (phy_cmd),
    .o_phy_wdata       (phy_wdata),
    .o_phy_wdata_en    (phy_wdata_en),
    .i_phy_rdata       (phy_rdata),
    .i_phy_rdata_valid (phy_rdata_valid),
    .i_phy_alert       (1'b0),
    .o_rd_valid        (rd_valid),
    .o_rd_tag          (rd_tag),
    .o_rd_addr         (rd_addr),
    .o_rd_burst        (rd_burst),
    .o_rd_fenced       (rd_fenced),
    .o_alert           (alert),
    .o_fence           (fence),
    .o_timeout         (timeout),
    .o_rdata_unexpected(rdata_unexpected)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  task automatic mismatch(string what);
    errors++;
    $display("[%0d] mismatch: %s", cycle, what);
    if (errors >= 10) fail($sformatf("%0d mismatches", errors));
  endtask

  function automatic int bank_of(tmc_phy_cmd_t cmd);
    return int'({cmd.rank, cmd.bg, cmd.ba});
  endfunction

  // one cycle of commands, in the rules of the issue stage: a RD only to an open bank, at most
  // one read per cycle, MRR in slot 1
  task automatic drive_commands(int read_pct);
    tmc_phy_cmd_t cmd;
    read_t        rd;
    int           bank;
    logic         plain_read;
    issue = '0;

    if ($urandom_range(99) < 30) begin
      cmd       = '0;
      cmd.valid = 1'b1;
      cmd.phase = 3'($urandom);
      cmd.cmd   = CMD_ACT;
      cmd.rank  = 1'($urandom);
      cmd.bg    = 3'($urandom);
      cmd.ba    = 2'($urandom);
      cmd.row   = 18'($urandom);
      issue[1]  = '{cmd: cmd, tag: '0};
    end

    if ($urandom_range(99) < read_pct) begin
      bank = $urandom_range(NUM_BANKS - 1);
      rd   = '{tag: tmc_tag_t'($urandom), addr: '0, data: {20{$urandom}}, due: 0};
      cmd  = '0;
      if (opened_at[bank] >= 0 && opened_at[bank] < cycle && !(issue[1].cmd.valid && bank_of(
          issue[1].cmd
        ) == bank)) begin
        cmd.valid = 1'b1;
        cmd.phase = 3'($urandom);
        plain_read = 1'($urandom_range(1));
        cmd.cmd = plain_read ? CMD_RD : CMD_RDA;
        {cmd.rank, cmd.bg, cmd.ba} = BANK_IDX_W'(bank);
        cmd.col = {7'($urandom), 4'b0000};
        // the row field of a column command carries nothing
        cmd.row = 18'($urandom);
        rd.addr = '{
          rank: cmd.rank,
          bg: cmd.bg,
          ba: cmd.ba,
          row: open_row[bank],
          col: cmd.col[10:4]
        };
        issue[0] = '{cmd: cmd, tag: rd.tag};
      end else if (!issue[1].cmd.valid) begin
        cmd.valid = 1'b1;
        cmd.phase = 3'($urandom);
        cmd.cmd   = CMD_MRR;
        cmd.rank  = 1'($urandom);
        cmd.mra   = 8'($urandom);
        issue[1]  = '{cmd: cmd, tag: rd.tag};
      end
      if (cmd.valid) begin
        rd.due = cycle + 6 + $urandom_range(4);
        if (rd.due <= last_due) rd.due = last_due + 1;
        last_due = rd.due;
        in_flight.push_back(rd);
        to_return.push_back(rd);
      end
    end

    // the model table follows the ACT of this cycle from the next cycle on
    if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT) begin
      open_row[bank_of(issue[1].cmd)]  = issue[1].cmd.row;
      opened_at[bank_of(issue[1].cmd)] = cycle;
    end
  endtask

  // each burst arrives whole, in issue order
  task automatic drive_data();
    phy_rdata_valid = '0;
    phy_rdata       = {20{$urandom}};
    if (to_return.size() != 0 && to_return[0].due <= cycle) begin
      read_t rd;
      rd              = to_return.pop_front();
      phy_rdata       = rd.data;
      phy_rdata_valid = '1;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    if (rst_n && (timeout || fence || rdata_unexpected)) mismatch("read timed out or unexpected");
    if (rst_n && rd_valid) begin
      if (in_flight.size() == 0) begin
        mismatch("read completed with none in flight");
      end else begin
        read_t rd;
        rd = in_flight.pop_front();
        if (rd_tag !== rd.tag) mismatch($sformatf("tag %p expected %p", rd_tag, rd.tag));
        if (rd_addr !== rd.addr) mismatch($sformatf("address %p expected %p", rd_addr, rd.addr));
        if (rd_burst !== rd.data) mismatch("burst data");
        checked++;
        if (rd.addr == '0) mrr_checked++;
      end
    end
  end

  task automatic run(int cycles, int read_pct);
    repeat (cycles) begin
      @(negedge clk);
      drive_commands(read_pct);
      drive_data();
      for (int k = 0; k < $bits(issue); k += 32) fold(32'(issue >> k));
      for (int k = 0; k < $bits(phy_rdata); k += 32) fold(32'(phy_rdata >> k));
      fold(32'(phy_rdata_valid));
    end
  endtask

  task automatic start(int reset_cycles);
    @(negedge clk);
    rst_n           = 1'b0;
    issue           = '0;
    phy_rdata_valid = '0;
    repeat (reset_cycles) @(negedge clk);
    in_flight.delete();
    to_return.delete();
    for (int b = 0; b < NUM_BANKS; b++) opened_at[b] = -1;
    last_due = 0;
    rst_n    = 1'b1;
  endtask

  initial begin
    int seed;
    int rounds;
    errors      = 0;
    checked     = 0;
    mrr_checked = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    issue       = '0;
    phy_rdata   = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    void'($urandom(seed));

    cfg            = '0;
    cfg.phy_rd_lat = 12'd2;
    cfg.rd_window  = 8'd200;
    tim            = '0;
    tim.cl         = 12'd20;
    tim.cwl        = 12'd18;
    cfg.phy_wr_off = 12'd8;

    // reset between rounds drops the row table with everything else in flight
    for (int r = 0; r < rounds; r++) begin
      start($urandom_range(3, 1));
      run(4000, 60);
      run(200, 0);
      if (in_flight.size() != 0) fail("reads still in flight");
    end

    $display("checked %0d reads, %0d of them MRR or all-zero", checked, mrr_checked);
    $display("stimulus digest %08h", stimulus_digest);
    if (errors != 0) fail($sformatf("%0d mismatches", errors));
    if (checked < 1000) fail("too few reads");
    $display("TEST PASSED");
    $finish;
  end

endmodule
