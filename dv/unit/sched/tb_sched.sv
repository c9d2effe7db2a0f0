// Scheduler unit testbench: tmc_sched with tmc_wbuf and a timing engine
module tb_sched;
  import tmc_pkg::*;
  import tmc_timing_pkg::tmc_delay_t;
  import tmc_timing_pkg::NUM_DELAYS;

  localparam int LINE_POOL_MAX = 4096;
  localparam longint MAX_CYCLES_DEFAULT = 200000;
  // cycles after which a batch that has issued no column gives way (Interface document,
  // Scheduling)
  localparam int STALL_LIMIT_TB = 16;
  // An entry is aged AGE_CAP cycles after its insert. Stage 1 sees it in the next cycle, stage 2
  // picks it in the one after, and stage 3 decides the close in the third. A column candidate
  // picked before the close was registered can still issue in the fourth.
  localparam int AGED_CLOSE_CYCLES = 4;
  // Between two visits to stage 3 a candidate spends one cycle each in stages 1 and 2, so its
  // PRE can come up to two cycles after the first legal cycle.
  localparam int AGED_PRE_SLACK = 2;

  typedef logic [LINE_W-1:0] line_data_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    logic [QOS_W-1:0]       qos;
    logic [PORT_W-1:0]      port;
  } rd_op_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] line;
    logic [QOS_W-1:0]       qos;
    line_data_t             data;
    logic [MASK_W-1:0]      mask;
    logic [PORT_W-1:0]      port;
  } wr_op_t;

  typedef struct {
    longint        due;
    logic          scrub;
    logic          rmw;
    int            idx;
    line_data_t    data;
    logic          poison;
  } ret_t;

  typedef struct {
    longint        due;
    logic          fwd;
    int            slot;
    int            idx;
    line_data_t    data;
    logic          poison;
  } wexp_t;

  // clock and reset
  logic clk;
  logic rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // configuration
  tmc_cfg_t    cfg;
  tmc_timing_t tim;
  int          jitter_pct;

  // DUT connections
  logic                                 rd_ins_valid;
  tmc_rd_ins_t                          rd_ins;
  logic                                 rq_ready;
  logic                                 wr_ins_valid;
  tmc_req_t                             wr_ins;
  line_data_t                           wr_ins_data;
  logic [MASK_W-1:0]                    wr_ins_mask;
  logic                                 wr_ins_ready;
  logic                                 wbuf_ins_valid;
  logic [WQ_IDX_W-1:0]                  wbuf_ins_idx;
  logic                                 wbuf_ins_merge;
  logic [WQ_DEPTH-1:0]                  wbuf_full;
  logic                                 wbuf_ins_hold;
  logic                                 wbuf_rd_hold;
  logic                                 wbuf_rd_valid;
  logic [WQ_IDX_W-1:0]                  wbuf_rd_idx;
  logic                                 wbuf_rd_fwd;
  logic [ROB_IDX_W-1:0]                 wbuf_rd_slot;
  logic                                 wline_valid;
  logic                                 wline_fwd;
  logic [ROB_IDX_W-1:0]                 wline_slot;
  line_data_t                           wline_data;
  logic                                 wline_poison;
  logic [WQ_DEPTH-1:0][LINE_ADDR_W-1:0] wq_line;
  logic [WQ_DEPTH-1:0]                  wq_pending;
  logic [NUM_BANKS-1:0]                 bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0]      bank_row;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] act_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] rd_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] wr_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] pre_mask;
  tmc_rank_mask_t [MAX_RANKS-1:0]       rank_mask;
  logic [NUM_BANKS-1:0]                 act_soon;
  logic [NUM_BANKS-1:0]                 rd_soon;
  logic [NUM_BANKS-1:0]                 wr_soon;
  logic [NUM_BANKS-1:0]                 pre_soon;
  tmc_issue_t [NUM_SLOTS-1:0]           issue;
  // the slots as the PHY interface registers them for the timing engine
  tmc_issue_t [NUM_SLOTS-1:0]           issue_r;
  logic [MAX_RANKS-1:0][NUM_PHASES-1:0] faw_next_mask;
  logic [MAX_RANKS-1:0]                 faw_next_soon;
  tmc_delay_t                           delay_next[NUM_DELAYS];
  logic                                 fill_valid;
  logic [WQ_IDX_W-1:0]                  fill_idx;
  logic                                 fill_ue;
  line_data_t                           fill_data;
  logic                                 fwd_credit;
  logic                                 fence;
  logic                                 err_valid;
  logic [ROB_IDX_W-1:0]                 err_slot;
  logic                                 err_ready;
  logic                                 wq_discard;
  tmc_maint_req_t                       maint;
  logic                                 maint_ack;
  tmc_act_gate_t                        gate;
  logic [PORT_W-1:0]                    act_port;
  logic                                 act_scrub;
  logic [MAX_RANKS-1:0]                 rank_pending;
  logic                                 sched_idle;
  logic                                 scrub_rd_valid;
  tmc_req_t                             scrub_rd;
  logic                                 scrub_rd_ready;
  logic                                 scrub_wr_valid;
  tmc_req_t                             scrub_wr;
  line_data_t                           scrub_wr_data;
  logic                                 scrub_wr_ready;
  logic                                 scrub_wr_drop;
  logic                                 wbuf_ins_scrub;

  tmc_sched u_sched (
    .clk             (clk),
    .rst_n           (rst_n),
    .i_cfg           (cfg),
    .i_tim           (tim),
    .i_rd_ins_valid  (rd_ins_valid),
    .i_rd_ins        (rd_ins),
    .o_rq_ready      (rq_ready),
    .i_wr_ins_valid  (wr_ins_valid),
    .i_wr_ins        (wr_ins),
    .i_wr_ins_mask   (wr_ins_mask),
    .o_wr_ins_ready  (wr_ins_ready),
    .i_scrub_rd_valid(scrub_rd_valid),
    .i_scrub_rd      (scrub_rd),
    .o_scrub_rd_ready(scrub_rd_ready),
    .i_scrub_wr_valid(scrub_wr_valid),
    .i_scrub_wr      (scrub_wr),
    .o_scrub_wr_ready(scrub_wr_ready),
    .o_scrub_wr_drop (scrub_wr_drop),
    .o_wbuf_ins_valid(wbuf_ins_valid),
    .o_wbuf_ins_idx  (wbuf_ins_idx),
    .o_wbuf_ins_merge(wbuf_ins_merge),
    .o_wbuf_ins_scrub(wbuf_ins_scrub),
    .i_wbuf_full     (wbuf_full),
    .i_wbuf_ins_hold (wbuf_ins_hold),
    .i_wbuf_rd_hold  (wbuf_rd_hold),
    .o_wbuf_rd_valid (wbuf_rd_valid),
    .o_wbuf_rd_idx   (wbuf_rd_idx),
    .o_wbuf_rd_fwd   (wbuf_rd_fwd),
    .o_wbuf_rd_slot  (wbuf_rd_slot),
    .o_wq_line       (wq_line),
    .o_wq_pending    (wq_pending),
    .o_bank_open     (bank_open),
    .o_bank_row      (bank_row),
    .i_act_mask      (act_mask),
    .i_rd_mask       (rd_mask),
    .i_wr_mask       (wr_mask),
    .i_pre_mask      (pre_mask),
    .i_rank_mask     (rank_mask),
    .i_faw_next_mask (faw_next_mask),
    .i_faw_next_soon (faw_next_soon),
    .i_delay_next    (delay_next),
    .i_act_soon      (act_soon),
    .i_rd_soon       (rd_soon),
    .i_wr_soon       (wr_soon),
    .i_pre_soon      (pre_soon),
    .o_issue         (issue),
    .o_act_port      (act_port),
    .o_act_scrub     (act_scrub),
    .o_rank_pending  (rank_pending),
    .o_idle          (sched_idle),
    .i_fill_valid    (fill_valid),
    .i_fill_idx      (fill_idx),
    .i_fill_ue       (fill_ue),
    .i_fill_fenced   (1'b0),
    .i_fwd_credit    (fwd_credit),
    .i_fence         (fence),
    .o_err_valid     (err_valid),
    .o_err_slot      (err_slot),
    .i_err_ready     (err_ready),
    .o_wq_discard    (wq_discard),
    .i_maint         (maint),
    .o_maint_ack     (maint_ack),
    .i_gate          (gate),
    .i_alert         (1'b0),
    .i_obligation    ('0)
  );

  tmc_wbuf u_wbuf (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_ins_valid  (wbuf_ins_valid),
    .i_ins_idx    (wbuf_ins_idx),
    .i_ins_merge  (wbuf_ins_merge),
    .i_ins_data   (wbuf_ins_scrub ? scrub_wr_data : wr_ins_data),
    .i_ins_mask   (wbuf_ins_scrub ? '1 : wr_ins_mask),
    .i_fill_valid (fill_valid),
    .i_fill_idx   (fill_idx),
    .i_fill_data  (fill_data),
    .i_fill_poison(fill_ue),
    .i_rd_valid   (wbuf_rd_valid),
    .i_rd_idx     (wbuf_rd_idx),
    .i_rd_fwd     (wbuf_rd_fwd),
    .i_rd_slot    (wbuf_rd_slot),
    .o_rd_valid   (wline_valid),
    .o_rd_fwd     (wline_fwd),
    .o_rd_slot    (wline_slot),
    .o_rd_data    (wline_data),
    .o_rd_poison  (wline_poison),
    .o_full       (wbuf_full),
    .o_ins_hold   (wbuf_ins_hold),
    .o_rd_hold    (wbuf_rd_hold)
  );

  // The timing engine gives the masks unless +mask_model selects the testbench model, whose
  // random holes exercise the stage 3 re-check.
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] eng_act_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] eng_rd_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] eng_wr_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] eng_pre_mask;
  tmc_rank_mask_t [MAX_RANKS-1:0]       eng_rank_mask;
  logic [NUM_BANKS-1:0]                 eng_act_soon;
  logic [NUM_BANKS-1:0]                 eng_rd_soon;
  logic [NUM_BANKS-1:0]                 eng_wr_soon;
  logic [NUM_BANKS-1:0]                 eng_pre_soon;
  logic [MAX_RANKS-1:0]                 eng_quiet;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] mdl_act_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] mdl_rd_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] mdl_wr_mask;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] mdl_pre_mask;
  tmc_rank_mask_t [MAX_RANKS-1:0]       mdl_rank_mask;
  logic [NUM_PHASES-1:0]                mdl_ca_mask;
  logic [NUM_BANKS-1:0]                 mdl_act_soon;
  logic [NUM_BANKS-1:0]                 mdl_rd_soon;
  logic [NUM_BANKS-1:0]                 mdl_wr_soon;
  logic [NUM_BANKS-1:0]                 mdl_pre_soon;
  bit                                   use_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_r <= '0;
    end else begin
      issue_r <= issue;
    end
  end

  tmc_timing u_timing (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_cfg          (cfg),
    .i_tim          (tim),
    .i_issue        (issue_r),
    .o_act_mask     (eng_act_mask),
    .o_rd_mask      (eng_rd_mask),
    .o_wr_mask      (eng_wr_mask),
    .o_pre_mask     (eng_pre_mask),
    .o_rank_mask    (eng_rank_mask),
    .o_faw_next_mask(faw_next_mask),
    .o_faw_next_soon(faw_next_soon),
    .o_delay_next   (delay_next),
    .o_act_soon     (eng_act_soon),
    .o_rd_soon      (eng_rd_soon),
    .o_wr_soon      (eng_wr_soon),
    .o_pre_soon     (eng_pre_soon),
    .o_quiet        (eng_quiet)
  );

  tb_sched_timing u_model (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_tim       (tim),
    .i_issue     (issue),
    .i_jitter_pct(jitter_pct),
    .o_act_mask  (mdl_act_mask),
    .o_rd_mask   (mdl_rd_mask),
    .o_wr_mask   (mdl_wr_mask),
    .o_pre_mask  (mdl_pre_mask),
    .o_rank_mask (mdl_rank_mask),
    .o_ca_mask   (mdl_ca_mask),
    .o_act_soon  (mdl_act_soon),
    .o_rd_soon   (mdl_rd_soon),
    .o_wr_soon   (mdl_wr_soon),
    .o_pre_soon  (mdl_pre_soon)
  );

  assign act_mask  = use_model ? mdl_act_mask : eng_act_mask;
  assign rd_mask   = use_model ? mdl_rd_mask : eng_rd_mask;
  assign wr_mask   = use_model ? mdl_wr_mask : eng_wr_mask;
  assign pre_mask  = use_model ? mdl_pre_mask : eng_pre_mask;
  assign rank_mask = use_model ? mdl_rank_mask : eng_rank_mask;
  assign act_soon  = use_model ? mdl_act_soon : eng_act_soon;
  assign rd_soon   = use_model ? mdl_rd_soon : eng_rd_soon;
  assign wr_soon   = use_model ? mdl_wr_soon : eng_wr_soon;
  assign pre_soon  = use_model ? mdl_pre_soon : eng_pre_soon;

  // ---------------------------------------------------------------------------------------
  // test knobs
  string  test;
  int     seed;
  longint max_cycles;
  int     rd_lat;
  int     credit_delay;
  int     err_ready_pct;
  int     gap_pct;
  int     maint_pct;
  int     block_pct;
  int     gate_pct;
  int     ue_pct;
  bit     no_final_check;

  // ---------------------------------------------------------------------------------------
  // reference state
  rd_op_t      rd_q[$];
  wr_op_t      wr_q[$];
  line_data_t  versions[longint][$];
  line_data_t  dram[longint];
  bit          dram_poison[longint];

  bit                     slot_busy[ROB_DEPTH];
  logic [LINE_ADDR_W-1:0] slot_line[ROB_DEPTH];
  int                     slot_minver[ROB_DEPTH];
  longint                 slot_ins_cycle[ROB_DEPTH];
  bit                     slot_issued[ROB_DEPTH];
  logic [PORT_W-1:0]      slot_port[ROB_DEPTH];
  longint                 slot_seq[ROB_DEPTH];
  longint                 seq_latency[longint];
  int                     seq_path[longint];

  line_data_t             sh_data[WQ_DEPTH];
  logic [MASK_W-1:0]      sh_mask[WQ_DEPTH];
  logic [LINE_ADDR_W-1:0] sh_line[WQ_DEPTH];
  bit                     sh_poison[WQ_DEPTH];
  bit                     sh_fill_wait[WQ_DEPTH];
  logic [PORT_W-1:0]      sh_port[WQ_DEPTH];
  bit                     sh_scrub[WQ_DEPTH];
  bit                     sh_alloc[WQ_DEPTH];
  bit                     sh_wr_issued[WQ_DEPTH];
  longint                 sh_free_at[WQ_DEPTH];
  longint                 sh_ins_cycle[WQ_DEPTH];

  // scrub requests: waiting to be offered, and taken but not issued
  logic [LINE_ADDR_W-1:0] scrub_rd_q[$];
  logic [LINE_ADDR_W-1:0] scrub_wr_q[$];
  logic [LINE_ADDR_W-1:0] scrub_pend[$];
  int                     scrub_pct;
  longint                 n_scrub_rd;
  longint                 n_scrub_wr;
  longint                 n_scrub_drop;
  longint                 n_scrub_act_blocked;
  longint                 rd_pushed;
  // cycle from which the current scrub request has been offered, -1 when none is
  longint                 scrub_rd_since;
  longint                 scrub_wr_since;
  // cycles of the last scrub insert of each kind, its wait, and the last scrub commands
  longint                 scrub_rd_taken_at;
  longint                 scrub_rd_wait;
  longint                 scrub_wr_taken_at;
  longint                 scrub_wr_wait;
  longint                 scrub_act_at;
  longint                 scrub_rd_cmd_at;
  longint                 scrub_wr_cmd_at;
  // the host limit of each queue is reported once per run
  bit                     host_rd_over;
  bit                     host_wr_over;

  bit                     tb_open[NUM_BANKS];
  // banks opened by an ACT that no column command has reached yet
  bit                     tb_ahead[NUM_BANKS];
  logic [ROW_W-1:0]       tb_row[NUM_BANKS];
  logic                   prev_spill;

  ret_t                   ret_q[$];
  wexp_t                  wexp_q[$];
  longint                 credit_q[$];
  int                     fwd_outstanding;

  // snapshot of the lookup tables, as a port sees them one cycle late
  logic [WQ_DEPTH-1:0][LINE_ADDR_W-1:0] snap_wq_line;
  logic [WQ_DEPTH-1:0]                  snap_wq_pending;
  logic [NUM_BANKS-1:0]                 snap_bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0]      snap_bank_row;

  // pending fill for the coming cycle
  bit                     fill_pend;
  int                     fill_pend_idx;
  line_data_t             fill_pend_data;
  bit                     fill_pend_ue;

  // statistics and event counts
  int     errors;
  longint n_rd_done;
  longint n_wr_acc;
  longint n_rd_acc;
  longint n_fwd;
  longint n_rmw;
  longint n_wr_cmd;
  longint wr_cmd_cycle[longint];
  longint n_rd_cmd;
  longint n_act;
  longint n_pre;
  longint n_auto_pre;
  longint n_recovery_rd;
  longint tb_wr_ck[NUM_BANKS];
  longint tb_act_ck[NUM_BANKS];
  // last cycle of each maintenance command per rank, for the repeat rule
  longint tb_maint_at[tmc_cmd_e][MAX_RANKS];
  longint n_maint_ack;
  longint n_ras_early;
  longint n_err_done;
  longint n_discard;
  longint n_closed_wait;
  longint n_stale_hit;
  longint n_prev_tie;
  bit     prev_wr_acc;
  logic [LINE_ADDR_W-1:0] prev_wr_line;
  longint n_same_tie;
  longint n_wr_merge;
  longint max_rd_latency;
  longint n_issue_lat;
  longint last_rd_issue_cycle;
  longint last_ack_cycle;
  tmc_cmd_e last_slot1_cmd;
  int       maint_keep;
  int       maint_left;
  int       n_act_pairs;
  bit       act_prev_rank_valid;
  int       act_prev_rank;

  // ---------------------------------------------------------------------------------------
  // address map of the testbench: col 6:0, ba 8:7, bg 11:9, rank 12, row 30:13
  function automatic tmc_daddr_t decode(logic [LINE_ADDR_W-1:0] line);
    tmc_daddr_t a;
    a.col  = line[6:0];
    a.ba   = line[8:7];
    a.bg   = line[11:9];
    a.rank = line[12];
    a.row  = line[30:13];
    return a;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] compose(int rank, int bg, int ba, int row, int col);
    logic [LINE_ADDR_W-1:0] line;
    line        = '0;
    line[6:0]   = 7'(col);
    line[8:7]   = 2'(ba);
    line[11:9]  = 3'(bg);
    line[12]    = 1'(rank);
    line[30:13] = 18'(row);
    return line;
  endfunction

  function automatic line_data_t init_data(logic [LINE_ADDR_W-1:0] line);
    line_data_t d;
    for (int w = 0; w < LINE_W / 32; w++) begin
      d[32*w+:32] = 32'(line) * 32'h9E37_79B9 + 32'(w) * 32'h0101_0101 + 32'h5A00_0000;
    end
    return d;
  endfunction

  function automatic line_data_t rand_data();
    line_data_t d;
    for (int w = 0; w < LINE_W / 32; w++) begin
      d[32*w+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic line_data_t merge(line_data_t old, line_data_t data, logic [MASK_W-1:0] mask);
    line_data_t r;
    r = old;
    for (int b = 0; b < MASK_W; b++) begin
      if (mask[b]) r[8*b+:8] = data[8*b+:8];
    end
    return r;
  endfunction

  function automatic void touch(logic [LINE_ADDR_W-1:0] line);
    if (!versions.exists(longint'(line))) begin
      versions[longint'(line)].push_back(init_data(line));
    end
    if (!dram.exists(longint'(line))) begin
      dram[longint'(line)] = init_data(line);
      dram_poison[longint'(line)] = 1'b0;
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  // read data must be one of the line versions since the read was inserted
  function automatic void check_read(int slot, line_data_t data, string how);
    longint line;
    bit ok;
    line = longint'(slot_line[slot]);
    ok = 1'b0;
    for (int k = slot_minver[slot]; k < versions[line].size(); k++) begin
      if (versions[line][k] == data) ok = 1'b1;
    end
    if (!ok) begin
      fail($sformatf("%s data for slot %0d line %h matches no version from %0d of %0d", how, slot,
                     line, slot_minver[slot], versions[line].size()));
    end
  endfunction

  function automatic void complete_read(int slot, int path);
    if (!slot_busy[slot]) begin
      fail($sformatf("completion for idle slot %0d", slot));
      return;
    end
    slot_busy[slot] = 1'b0;
    seq_path[slot_seq[slot]] = path;
    seq_latency[slot_seq[slot]] = cycle - slot_ins_cycle[slot];
    if (seq_latency[slot_seq[slot]] > max_rd_latency) max_rd_latency = seq_latency[slot_seq[slot]];
    n_rd_done++;
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < ROB_DEPTH; s++) begin
      if (!slot_busy[s]) return s;
    end
    return -1;
  endfunction

  function automatic int reads_busy();
    int n;
    n = 0;
    for (int s = 0; s < ROB_DEPTH; s++) n += int'(slot_busy[s]);
    return n;
  endfunction

  function automatic logic [NUM_PHASES-1:0] rank_field(tmc_rank_mask_t m, tmc_cmd_e cmd,
                                                        logic [BA_W-1:0] ba);
    case (cmd)
      CMD_PREAB: return m.prea;
      CMD_REFAB: return m.refab;
      CMD_REFSB: return m.refsb[ba];
      CMD_RFMAB: return m.rfm;
      CMD_MRW:   return m.mrw;
      CMD_MRR:   return m.mrr;
      CMD_MPC:   return m.mpc;
      CMD_PDE:   return m.pde;
      CMD_PDX:   return m.pdx;
      CMD_SRE:   return m.sre;
      CMD_SRX:   return m.srx;
      default:   return '0;
    endcase
  endfunction

  // some queued request of the port, or of the scrubber, needs the row
  function automatic bit act_port_queued(int b, logic [ROW_W-1:0] row, logic [PORT_W-1:0] port,
                                         bit scrub);
    for (int k = 0; k < ROB_DEPTH; k++) begin
      tmc_daddr_t a;
      a = decode(slot_line[k]);
      if (!scrub && slot_busy[k] && !slot_issued[k] && slot_port[k] == port &&
          int'(bank_index(a)) == b && a.row == row) begin
        return 1'b1;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      tmc_daddr_t a;
      a = decode(sh_line[e]);
      if (sh_alloc[e] && !sh_wr_issued[e] && sh_scrub[e] == scrub && (scrub || sh_port[e] == port)
          && int'(bank_index(a)) == b && a.row == row) begin
        return 1'b1;
      end
    end
    foreach (scrub_pend[i]) begin
      tmc_daddr_t a;
      a = decode(scrub_pend[i]);
      if (scrub && int'(bank_index(a)) == b && a.row == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  // some write entry still holds the line, issued or not
  function automatic bit wq_holds(logic [LINE_ADDR_W-1:0] line);
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (sh_alloc[e] && cycle < sh_free_at[e] && sh_line[e] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ranks with a queued request, and whether anything is queued at all
  function automatic logic [MAX_RANKS-1:0] ranks_queued();
    logic [MAX_RANKS-1:0] r;
    r = '0;
    for (int k = 0; k < ROB_DEPTH; k++) begin
      if (slot_busy[k] && !slot_issued[k]) r[decode(slot_line[k]).rank] = 1'b1;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (sh_alloc[e] && !sh_wr_issued[e]) r[decode(sh_line[e]).rank] = 1'b1;
    end
    foreach (scrub_pend[i]) r[decode(scrub_pend[i]).rank] = 1'b1;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // command checker: masks, CA bus, bank state, addresses and the data model
  bit                     act_seen;
  int                     act_seen_bank;
  logic [ROW_W-1:0]       act_seen_row;
  logic [NUM_PORTS-1:0]   act_seen_block;

  task automatic check_issue();
    logic [NUM_PHASES:0] used;
    logic spill;
    longint auto_pre_ck;
    bit auto_pre_bad;
    if (act_seen) begin
      // a scrub ACT is charged to no port, so no port's throttle holds it
      if (act_seen_block[act_port] && !act_scrub) begin
        fail($sformatf("ACT for throttled port %0d", act_port));
      end
      if (act_scrub && act_seen_block[0]) n_scrub_act_blocked++;
      if (act_scrub) scrub_act_at = cycle - 1;
      if (!act_port_queued(act_seen_bank, act_seen_row, act_port, act_scrub)) begin
        fail($sformatf("ACT of bank %0d row %0d names port %0d scrub %0b, which has no request there",
                       act_seen_bank, act_seen_row, act_port, act_scrub));
      end
      act_seen = 1'b0;
    end
    used = '0;
    spill = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t c;
      int b;
      int p;
      c = issue[s].cmd;
      if (!c.valid) continue;
      b = int'({c.rank, c.bg, c.ba});
      p = int'(c.phase);

      // CA bus
      if (used[p] || (is_two_ck(c.cmd) && used[p+1])) fail("the two slots overlap on the CA bus");
      used[p] = 1'b1;
      if (is_two_ck(c.cmd)) begin
        used[p+1] = 1'b1;
        if (p == 7) spill = 1'b1;
      end
      if (p == 0 && prev_spill) fail("phase 0 used after a phase 7 spill");

      // masks given in this cycle
      case (c.cmd)
        CMD_RD, CMD_RDA: if (!rd_mask[b][p]) fail($sformatf("RD to bank %0d phase %0d against the mask", b, p));
        CMD_WR, CMD_WRA: if (!wr_mask[b][p]) fail($sformatf("WR to bank %0d phase %0d against the mask", b, p));
        CMD_ACT:         if (!act_mask[b][p]) fail($sformatf("ACT to bank %0d phase %0d against the mask", b, p));
        CMD_PREPB:       if (!pre_mask[b][p]) fail($sformatf("PRE to bank %0d phase %0d against the mask", b, p));
        default: begin
          logic [NUM_PHASES-1:0] rm;
          rm = rank_field(rank_mask[c.rank], c.cmd, c.ba);
          if (!rm[p]) begin
            fail($sformatf("%s to rank %0d phase %0d against the rank mask", c.cmd.name(), c.rank, p));
          end
        end
      endcase

      if ((s == 0) != is_column(c.cmd)) fail($sformatf("%s in slot %0d", c.cmd.name(), s));

      // bank state and the data model
      case (c.cmd)
        CMD_ACT: begin
          if (tb_open[b]) fail($sformatf("ACT to open bank %0d", b));
          if (gate.act_block[c.rank]) fail("ACT while the ACT gate is closed");
          if (gate.bank_act_block[b]) fail($sformatf("ACT to bank %0d through its bank gate", b));
          // the port comes with the registered slots, so it is checked in the next cycle
          act_seen       = 1'b1;
          act_seen_bank  = b;
          act_seen_row   = c.row;
          act_seen_block = gate.port_act_block;
          if (maint.valid && (maint.block_act || maint.drain) && maint.rank == c.rank) begin
            fail("ACT to a rank held by a maintenance request");
          end
          // an ACT right behind an ACT to the rank needs the gate for one more ACT open
          if (act_prev_rank_valid && act_prev_rank == int'(c.rank)) begin
            n_act_pairs++;
            if (gate.act_block_next[c.rank]) begin
              fail($sformatf("second ACT to rank %0d through its gate for one more ACT", c.rank));
            end
          end
          tb_open[b] = 1'b1;
          tb_ahead[b] = 1'b1;
          tb_row[b]  = c.row;
          tb_act_ck[b] = 8 * cycle + p;
          n_act++;
        end
        CMD_PREPB: begin
          if (!tb_open[b]) fail($sformatf("PRE to closed bank %0d", b));
          tb_open[b] = 1'b0;
          tb_ahead[b] = 1'b0;
          n_pre++;
        end
        CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_REFSB, CMD_SRE, CMD_MPC, CMD_MRW: begin
          for (int k = 0; k < BANKS_PER_RANK; k++) begin
            int bb;
            bb = int'(c.rank) * BANKS_PER_RANK + k;
            if (c.cmd == CMD_REFSB && k % 4 != int'(c.ba)) continue;
            if (c.cmd != CMD_PREAB && tb_open[bb]) begin
              fail($sformatf("%s with bank %0d open", c.cmd.name(), bb));
            end
            if (c.cmd == CMD_PREAB) begin
              tb_open[bb] = 1'b0;
              tb_ahead[bb] = 1'b0;
            end
          end
        end
        CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
          logic [LINE_ADDR_W-1:0] line;
          tmc_daddr_t a;
          if (fence) fail("column command after the fence");
          if (c.cmd inside {CMD_RD, CMD_RDA} && gate.rd_block[c.rank]) begin
            fail($sformatf("%s to rank %0d through the read gate", c.cmd.name(), c.rank));
          end
          if (c.cmd inside {CMD_WR, CMD_WRA} && gate.wr_block[c.rank]) begin
            fail($sformatf("%s to rank %0d through the write gate", c.cmd.name(), c.rank));
          end
          if (c.cmd inside {CMD_RD, CMD_RDA} && issue[s].tag.kind == RD_SCRUB) begin
            int k;
            k = -1;
            foreach (scrub_pend[i]) begin
              tmc_daddr_t sa;
              sa = decode(scrub_pend[i]);
              if (k < 0 && {sa.rank, sa.bg, sa.ba} == {c.rank, c.bg, c.ba} &&
                  {sa.col, 4'b0} == c.col && tb_row[b] == sa.row) begin
                k = i;
              end
            end
            if (k < 0) begin
              fail($sformatf("scrub %s to bank %0d matches no queued scrub read", c.cmd.name(), b));
              line = '0;
            end else begin
              line = scrub_pend[k];
              scrub_pend.delete(k);
            end
            ret_q.push_back('{due: cycle + rd_lat, scrub: 1'b1, rmw: 1'b0, idx: 0,
                              data: dram[longint'(line)], poison: dram_poison[longint'(line)]});
            n_scrub_rd++;
            scrub_rd_cmd_at = cycle;
          end else if (c.cmd inside {CMD_RD, CMD_RDA} && issue[s].tag.kind == RD_HOST) begin
            int slot;
            slot = int'(issue[s].tag.idx);
            if (!slot_busy[slot] || slot_issued[slot]) fail($sformatf("RD for slot %0d not queued", slot));
            slot_issued[slot] = 1'b1;
            line = slot_line[slot];
            ret_q.push_back('{due: cycle + rd_lat, scrub: 1'b0, rmw: 1'b0, idx: slot,
                              data: dram[longint'(line)], poison: dram_poison[longint'(line)]});
            n_rd_cmd++;
            last_rd_issue_cycle = cycle;
            if (cycle == slot_ins_cycle[slot] + 1) n_issue_lat++;
          end else if (c.cmd inside {CMD_RD, CMD_RDA}) begin
            int idx;
            if (issue[s].tag.kind != RD_RMW) fail("read with an unexpected tag kind");
            idx = int'(issue[s].tag.idx);
            line = sh_line[idx];
            if (sh_fill_wait[idx]) fail($sformatf("second RMW read for entry %0d", idx));
            sh_fill_wait[idx] = 1'b1;
            ret_q.push_back('{due: cycle + rd_lat, scrub: 1'b0, rmw: 1'b1, idx: idx,
                              data: dram[longint'(line)], poison: dram_poison[longint'(line)]});
            n_rmw++;
          end else begin
            int idx;
            idx = int'(issue[s].tag.idx);
            line = sh_line[idx];
            if (sh_mask[idx] != '1) fail($sformatf("WR of incomplete entry %0d", idx));
            if (sh_fill_wait[idx]) fail($sformatf("WR of entry %0d before its fill", idx));
            dram[longint'(line)] = sh_data[idx];
            dram_poison[longint'(line)] = sh_poison[idx];
            wexp_q.push_back('{due: cycle + 2, fwd: 1'b0, slot: 0, idx: idx, data: sh_data[idx],
                               poison: sh_poison[idx]});
            sh_wr_issued[idx] = 1'b1;
            sh_free_at[idx] = cycle + 2;
            wr_cmd_cycle[longint'(line)] = cycle;
            n_wr_cmd++;
            if (sh_scrub[idx]) scrub_wr_cmd_at = cycle;
          end
          // write recovery: an RDA precharges at T + tRTP, which must not come before
          // WR + CWL + 8 + tWR of the bank's last write
          auto_pre_ck = 8 * cycle + p + (c.cmd inside {CMD_WR, CMD_WRA} ?
            longint'(tim.cwl) + 8 + longint'(tim.t_wr) : longint'(tim.t_rtp));
          auto_pre_bad = 1'b0;
          if (c.cmd inside {CMD_WR, CMD_WRA}) begin
            tb_wr_ck[b] = 8 * cycle + p;
          end else if (8 * cycle + p + longint'(tim.t_rtp) <
                       tb_wr_ck[b] + longint'(tim.cwl) + 8 + longint'(tim.t_wr)) begin
            n_recovery_rd++;
            auto_pre_bad = 1'b1;
            if (c.cmd == CMD_RDA) begin
              fail($sformatf("RDA to bank %0d precharges inside tWR of the last WR", b));
            end
          end
          // the internal precharge counts as a PRE of the bank, so tRAS from its ACT applies
          if (auto_pre_ck < tb_act_ck[b] + longint'(tim.t_ras)) begin
            n_ras_early++;
            auto_pre_bad = 1'b1;
            if (c.cmd inside {CMD_RDA, CMD_WRA}) begin
              fail($sformatf("%s to bank %0d precharges at CK %0d, before ACT + tRAS at CK %0d",
                             c.cmd.name(), b, auto_pre_ck, tb_act_ck[b] + longint'(tim.t_ras)));
            end
          end

          a = decode(line);
          if (a.rank != c.rank || a.bg != c.bg || a.ba != c.ba || {a.col, 4'b0} != c.col) begin
            fail($sformatf("%s address does not match line %h", c.cmd.name(), line));
          end
          if (!tb_open[b] || tb_row[b] != a.row) begin
            fail($sformatf("%s to bank %0d without its row open", c.cmd.name(), b));
          end
          tb_ahead[b] = 1'b0;
          if (c.cmd inside {CMD_RDA, CMD_WRA}) begin
            tb_open[b] = 1'b0;
            n_auto_pre++;
          end else if (cfg.page_policy == PAGE_CLOSED && !auto_pre_bad) begin
            fail("column command without auto-precharge under the closed page policy");
          end
        end
        default: ;
      endcase
      if (s == 1) last_slot1_cmd = c.cmd;

      // the same maintenance command to the same rank at least three cycles apart
      if (s == 1 && !(c.cmd inside {CMD_ACT, CMD_PREPB})) begin
        if (tb_maint_at.exists(c.cmd) && tb_maint_at[c.cmd][c.rank] > cycle - 3) begin
          fail($sformatf("%s to rank %0d in cycles %0d and %0d", c.cmd.name(), c.rank,
                         tb_maint_at[c.cmd][c.rank], cycle));
        end
        if (!tb_maint_at.exists(c.cmd)) begin
          for (int r = 0; r < MAX_RANKS; r++) tb_maint_at[c.cmd][r] = -100;
        end
        tb_maint_at[c.cmd][c.rank] = cycle;
      end
    end
    prev_spill = spill;
    act_prev_rank_valid = issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT;
    act_prev_rank = int'(issue[1].cmd.rank);

    // forward
    if (wbuf_rd_valid && wbuf_rd_fwd) begin
      int slot;
      int idx;
      slot = int'(wbuf_rd_slot);
      idx  = int'(wbuf_rd_idx);
      if (fence) fail("forward after the fence");
      if (!slot_busy[slot] || slot_issued[slot]) fail($sformatf("forward for slot %0d not queued", slot));
      if (sh_line[idx] != slot_line[slot]) fail($sformatf("forward from entry %0d of another line", idx));
      if (sh_mask[idx] != '1) fail($sformatf("forward from incomplete entry %0d", idx));
      if (sh_poison[idx]) fail($sformatf("forward from poisoned entry %0d", idx));
      slot_issued[slot] = 1'b1;
      fwd_outstanding++;
      if (fwd_outstanding > FWD_DEPTH) fail("more forwards outstanding than the buffer holds");
      wexp_q.push_back('{due: cycle + 2, fwd: 1'b1, slot: slot, idx: idx, data: sh_data[idx],
                         poison: sh_poison[idx]});
      n_fwd++;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Rows left open by RD or WR under the closed and adaptive policies. A column command without
  // auto-precharge after which no queued entry hits the row owes its bank a PREpb. The PRE is
  // legal from the later of ACT + tRAS, T + tRTP for a read and the last WR + CWL + 8 + tWR.
  // The issue stage sees the column command's bank unclaimed in the next cycle, picks it there
  // and issues its PRE in the cycle after, and it picks a bank one cycle ahead of the PRE's
  // first legal cycle. So the PRE is due in the later of the legal cycle and T + 2 cycles,
  // with one more cycle for a phase that the column command takes on the CA bus. Each other
  // command on the row slot meanwhile can cost the close two cycles (the slot, then the pick
  // that passed over the bank).
  localparam int CLOSE_PICK = 2;
  localparam int CLOSE_CA = 1;
  localparam int CLOSE_PER_ROW_CMD = 2;

  bit     close_watch;
  longint close_ready[NUM_BANKS];
  longint close_by[NUM_BANKS];
  longint n_close_owed;
  longint n_close_owed_wr;
  longint n_close_done;
  longint n_close_kept;
  longint close_late_max;

  // a queued read or write inserted before the given cycle hits the row
  function automatic bit row_needed(int b, logic [ROW_W-1:0] row, longint limit);
    for (int k = 0; k < ROB_DEPTH; k++) begin
      tmc_daddr_t a;
      a = decode(slot_line[k]);
      if (slot_busy[k] && !slot_issued[k] && slot_ins_cycle[k] < limit &&
          int'({a.rank, a.bg, a.ba}) == b && a.row == row) begin
        return 1'b1;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      tmc_daddr_t a;
      a = decode(sh_line[e]);
      if (sh_alloc[e] && !sh_wr_issued[e] && sh_ins_cycle[e] < limit &&
          int'({a.rank, a.bg, a.ba}) == b && a.row == row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_close();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      tmc_phy_cmd_t c;
      int b;
      c = issue[s].cmd;
      if (!c.valid) continue;
      b = cmd_bank(c);
      case (c.cmd)
        CMD_RD, CMD_WR: begin
          if (!row_needed(b, tb_row[b], cycle + 1)) begin
            longint legal_ck;
            legal_ck = tb_act_ck[b] + longint'(tim.t_ras);
            if (c.cmd == CMD_RD) begin
              legal_ck = legal_ck > 8 * cycle + c.phase + longint'(tim.t_rtp) ? legal_ck :
                8 * cycle + c.phase + longint'(tim.t_rtp);
            end
            if (tb_wr_ck[b] + longint'(tim.cwl) + 8 + longint'(tim.t_wr) > legal_ck) begin
              legal_ck = tb_wr_ck[b] + longint'(tim.cwl) + 8 + longint'(tim.t_wr);
            end
            close_ready[b] = legal_ck / 8 > cycle + CLOSE_PICK ? legal_ck / 8 : cycle + CLOSE_PICK;
            close_by[b] = close_ready[b] + CLOSE_CA;
            n_close_owed++;
            if (c.cmd == CMD_WR) n_close_owed_wr++;
          end else begin
            close_by[b] = -1;
          end
        end
        CMD_RDA, CMD_WRA, CMD_ACT: close_by[b] = -1;
        CMD_PREPB: begin
          if (row_needed(b, tb_row[b], cycle)) begin
            fail($sformatf("PRE to bank %0d closes row %0d while a queued entry hits it", b,
                           tb_row[b]));
          end
          if (close_by[b] >= 0) begin
            n_close_done++;
            if (cycle - close_ready[b] > close_late_max) close_late_max = cycle - close_ready[b];
          end
          close_by[b] = -1;
        end
        default: ;
      endcase
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (close_by[b] < 0) continue;
      if (!tb_open[b]) begin
        close_by[b] = -1;
      end else if (row_needed(b, tb_row[b], cycle + 1)) begin
        // a hit inserted since: its own column command owes the close
        n_close_kept++;
        close_by[b] = -1;
      end else if (cycle >= close_by[b]) begin
        fail($sformatf("row %0d of bank %0d still open at cycle %0d, PRE due by %0d", tb_row[b],
                       b, cycle, close_by[b]));
        close_by[b] = -1;
      end else if (cycle >= close_ready[b] && issue[1].cmd.valid && cmd_bank(issue[1].cmd) != b)
          begin
        close_by[b] += CLOSE_PER_ROW_CMD;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Exact check against the testbench model, whose masks have seen every earlier command,
  // and the outcome of the two stage 3 candidates of each slot. It runs at the falling edge,
  // when the slots of the cycle and the model's state before them are settled. The candidates
  // are read from the issue stage's registers, and the reason a first row candidate was passed
  // over comes from the model.
  bit     model_check;
  bit     maint_seen;
  longint n_col_second;
  longint n_col_second_row;
  longint n_row_second;
  longint n_row_why[string];
  longint n_faw_run;
  longint act_last[MAX_RANKS][2];

  function automatic logic [NUM_PHASES-1:0] model_legal(longint at);
    logic [NUM_PHASES-1:0] m;
    for (int p = 0; p < NUM_PHASES; p++) m[p] = 8 * u_model.cycle + p >= at;
    return m;
  endfunction

  // phases of a row-slot command that stay clear of the column command of the cycle
  function automatic logic [NUM_PHASES-1:0] beside_column(logic [NUM_PHASES-1:0] m, bit two_ck);
    logic [NUM_PHASES:0] used;
    logic [NUM_PHASES-1:0] r;
    used = '0;
    if (issue[0].cmd.valid) begin
      used[issue[0].cmd.phase]     = 1'b1;
      used[issue[0].cmd.phase + 1] = 1'b1;
    end
    for (int p = 0; p < NUM_PHASES; p++) r[p] = m[p] && !used[p] && !(two_ck && used[p+1]);
    if (prev_spill) r[0] = 1'b0;
    return r;
  endfunction

  function automatic int cmd_bank(tmc_phy_cmd_t c);
    return int'({c.rank, c.bg, c.ba});
  endfunction

  always @(negedge clk) begin
    if (rst_n && cycle > 8) begin
      tmc_phy_cmd_t c0;
      tmc_phy_cmd_t c1;
      c0 = issue[0].cmd;
      c1 = issue[1].cmd;

      if (c0.valid && c1.valid && c1.cmd inside {CMD_ACT, CMD_PREPB} && cmd_bank(c0) == cmd_bank(c1)) begin
        fail($sformatf("%s and %s to bank %0d in one cycle", c0.cmd.name(), c1.cmd.name(), cmd_bank(c0)));
      end

      // Every command against the exact masks, when the design works from the engine's. The
      // model adds tRP to the refresh and RFM times, which the engine does not, so the check
      // ends at the first maintenance command of a run.
      if (c1.valid && !(c1.cmd inside {CMD_ACT, CMD_PREPB})) maint_seen = 1'b1;
      if (model_check && !use_model && !maint_seen) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          tmc_phy_cmd_t c;
          int b;
          int p;
          c = issue[s].cmd;
          if (!c.valid) continue;
          b = cmd_bank(c);
          p = int'(c.phase);
          case (c.cmd)
            CMD_RD, CMD_RDA: if (!mdl_rd_mask[b][p]) fail($sformatf("RD to bank %0d phase %0d breaks the model's timing", b, p));
            CMD_WR, CMD_WRA: if (!mdl_wr_mask[b][p]) fail($sformatf("WR to bank %0d phase %0d breaks the model's timing", b, p));
            CMD_ACT:         if (!mdl_act_mask[b][p]) fail($sformatf("ACT to bank %0d phase %0d breaks the model's timing", b, p));
            CMD_PREPB:       if (!mdl_pre_mask[b][p]) fail($sformatf("PRE to bank %0d phase %0d breaks the model's timing", b, p));
            default: ;
          endcase
        end
      end

      // ACTs to a rank in three consecutive cycles, the last one placed by tFAW
      if (c1.valid && c1.cmd == CMD_ACT) begin
        int r;
        r = int'(c1.rank);
        if (act_last[r][0] == cycle - 1 && act_last[r][1] == cycle - 2 &&
            model_legal(u_model.rank_faw_at[r]) != '1) begin
          n_faw_run++;
        end
        act_last[r][1] = act_last[r][0];
        act_last[r][0] = cycle;
      end

      // the first column candidate failed and the second issued
      begin
        tmc_sched_pkg::tmc_col_cand_t k0;
        tmc_sched_pkg::tmc_col_cand_t k1;
        k0 = u_sched.u_issue.col_r[0];
        k1 = u_sched.u_issue.col_r[1];
        if (c0.valid && k0.valid && k1.valid && cmd_bank(c0) == int'(bank_index(k1.addr)) &&
            c0.col == {k1.addr.col, 4'b0000}) begin
          n_col_second++;
          for (int k = 0; k < 2; k++) begin
            if (u_sched.u_issue.row_r[k].valid &&
                bank_index(u_sched.u_issue.row_r[k].addr) == bank_index(k1.addr)) begin
              n_col_second_row++;
            end
          end
        end
      end

      // the first row candidate failed and the second issued: why the first could not go
      begin
        tmc_sched_pkg::tmc_row_cand_t k0;
        tmc_sched_pkg::tmc_row_cand_t k1;
        k0 = u_sched.u_issue.row_r[0];
        k1 = u_sched.u_issue.row_r[1];
        if (c1.valid && c1.cmd inside {CMD_ACT, CMD_PREPB} && k0.valid && k1.valid &&
            cmd_bank(c1) == int'(bank_index(k1.addr))) begin
          int b;
          int r;
          int g;
          bit act;
          logic [NUM_PHASES-1:0] exact;
          logic [NUM_PHASES-1:0] eng;
          n_row_second++;
          b = int'(bank_index(k0.addr));
          r = int'(k0.addr.rank);
          g = int'(k0.addr.bg);
          act = !tb_open[b];
          if (act) begin
            exact = model_legal(u_model.act_at[b]) & model_legal(u_model.bg_act_at[r][g]) &
              model_legal(u_model.rank_rrd_at[r]) & model_legal(u_model.rank_faw_at[r]);
            eng = eng_act_mask[b];
            if (model_legal(u_model.bg_act_at[r][g]) == '0) n_row_why["tRRD_L"]++;
            if (model_legal(u_model.rank_faw_at[r]) == '0) n_row_why["tFAW"]++;
          end else begin
            exact = model_legal(u_model.pre_at[b]);
            eng = eng_pre_mask[b];
          end
          if (c0.valid && cmd_bank(c0) == b) n_row_why["column_bank"]++;
          if (exact != '0 && beside_column(exact, act) == '0) n_row_why["ca_bus"]++;
          if (beside_column(eng, act) != '0 && beside_column(exact, act) == '0) begin
            n_row_why["correction"]++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read-soon bits that the issue stage gives stage 1, against the model's own soon bits,
  // which have seen every command up to the previous cycle as the corrected bits must. Only
  // open banks are compared, since a read to a closed bank is never legal and nothing uses
  // its bit. The corrected bits of a rank are empty after a maintenance command to it, so
  // the check ends at the first one, like the mask check above.
  bit                   soon_check;
  logic [MAX_RANKS-1:0] soon_prev_rank;
  longint               n_soon_open;
  longint               n_soon_held;
  longint               n_soon_corrected;

  always @(negedge clk) begin
    if (!rst_n) begin
      soon_prev_rank = '0;
    end else begin
      if (soon_check && cycle > 8 && !use_model && !maint_seen) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          logic expect_soon;
          logic got_soon;
          if (!tb_open[b]) continue;
          expect_soon = mdl_rd_soon[b];
          got_soon = u_sched.u_issue.o_rd_soon[b];
          n_soon_open++;
          if (!expect_soon && !soon_prev_rank[b / BANKS_PER_RANK]) n_soon_held++;
          if (!expect_soon && eng_rd_soon[b]) n_soon_corrected++;
          if (got_soon != expect_soon) begin
            fail($sformatf("read-soon bit of open bank %0d is %0b, the model's is %0b", b,
                           got_soon, expect_soon));
          end
        end
      end

      // ranks that took a command in this cycle
      soon_prev_rank = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (issue[s].cmd.valid) soon_prev_rank[issue[s].cmd.rank] = 1'b1;
      end
    end
  end

  // The candidate outcomes, printed by every test and checked by the tests written for them.
  function automatic void report_second();
    $display("second candidates issued: column %0d (beside a row candidate to its bank %0d), row %0d",
             n_col_second, n_col_second_row, n_row_second);
    foreach (n_row_why[why]) $display("  first row candidate passed over for %s: %0d", why, n_row_why[why]);
    $display("ACTs in the third of three consecutive cycles with tFAW binding: %0d", n_faw_run);
  endfunction

  // queue state for a failing run
  task automatic dump_state();
    $display("write mode %0d, credits ok %0d, close %0d bank %0d, fence %0d",
             u_sched.write_mode_r, u_sched.credit_ok, u_sched.close_valid, u_sched.close_bank, fence);
    $display("model cycle %0d act %0d rd %0d pre %0d rank act %0d rd %0d bg act %0d rd %0d faw %p",
             u_model.cycle, u_model.act_at[0], u_model.rd_at[0], u_model.pre_at[0],
             u_model.rank_act_at[0], u_model.rank_rd_at[0], u_model.bg_act_at[0][0],
             u_model.bg_rd_at[0][0], u_model.faw[0]);
    $display("row cand %p", u_sched.u_issue.row_r);
    $display("col cand %p", u_sched.u_issue.col_r);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (tb_open[b] || bank_open[b]) begin
        $display("bank %0d: model %0d/%0d dut %0d/%0d act %b pre %b rd %b soon %0d%0d%0d", b,
                 tb_open[b], tb_row[b], bank_open[b], bank_row[b], act_mask[b], pre_mask[b],
                 rd_mask[b], act_soon[b], pre_soon[b], rd_soon[b]);
      end
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (u_sched.u_rq.valid_r[e]) begin
        $display("rq %2d: bank %2d row %0d hit %0d tied %0d/%0d blocked %0d aged %0d col %0d row %0d open %0d/%0d",
                 e, bank_index(u_sched.u_rq.addr_r[e]), u_sched.u_rq.addr_r[e].row,
                 u_sched.u_rq.hit_r[e], u_sched.u_rq.tied_r[e], u_sched.u_rq.tie_r[e],
                 u_sched.u_rq.blocked_r[e], u_sched.u_rq.aged_r[e], u_sched.u_rq.col_rdy_r[e],
                 u_sched.u_rq.row_rdy_r[e], bank_open[bank_index(u_sched.u_rq.addr_r[e])],
                 bank_row[bank_index(u_sched.u_rq.addr_r[e])]);
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (u_sched.u_wq.valid_r[e]) begin
        $display("wq %2d: bank %2d row %0d hit %0d pending %0d fill %0d full %0d col %0d row %0d",
                 e, bank_index(u_sched.u_wq.addr_r[e]), u_sched.u_wq.addr_r[e].row,
                 u_sched.u_wq.hit_r[e], u_sched.u_wq.pending_r[e], u_sched.u_wq.fill_wait_r[e],
                 wbuf_full[e], u_sched.u_wq.col_rdy_r[e], u_sched.u_wq.row_rdy_r[e]);
      end
    end
  endtask

  // deadline of the running wait_idle, 0 when none runs
  longint idle_deadline;
  longint idle_limit;

  // cycle trace of the stage 3 candidates
  bit trace;
  longint trace_from;
  longint trace_to;

  always @(posedge clk) begin
    if (trace && cycle >= trace_from && cycle <= trace_to) begin
      $display("[%0d] mode %0d close %0d/%0d col %0d/%0d/%0d row %0d/%0d/p%0d/r%0d s0 %0d %s s1 %0d %s rq0 v%0d a%0d h%0d rr%0d b%0d presoon %0d aged_hit %0d%0d",
               cycle, u_sched.write_mode_r, u_sched.close_valid, u_sched.close_bank,
               u_sched.u_issue.col_r[0].valid, u_sched.u_issue.col_r[0].idx, u_sched.u_issue.col_r[0].kind,
               u_sched.u_issue.row_r[0].valid, u_sched.u_issue.row_r[0].idx, u_sched.u_issue.row_r[0].prio,
               u_sched.u_issue.row_r[0].addr.row, issue[0].cmd.valid, issue[0].cmd.cmd.name(),
               issue[1].cmd.valid, issue[1].cmd.cmd.name(), u_sched.u_rq.valid_r[0],
               u_sched.u_rq.aged_r[0], u_sched.u_rq.hit_r[0], u_sched.u_rq.row_rdy_r[0],
               u_sched.u_rq.blocked_r[0], pre_soon[0], u_sched.rq_aged_hit[0], u_sched.wq_aged_hit[0]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // the engine: one step per clock edge, working on what the DUT did in the cycle that ended
  rd_op_t  rd_cur;
  wr_op_t  wr_cur;
  bit      rd_cur_valid;
  bit      wr_cur_valid;
  int      rd_cur_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      // No insert is taken in reset. Whatever was queued is gone, so DRAM holds the truth.
      cycle <= cycle + 1;
      if (cycle > 1 && (rq_ready || wr_ins_ready || scrub_rd_ready || scrub_wr_ready)) begin
        fail("insert ready while in reset");
      end
      fill_valid      <= 1'b0;
      fwd_credit      <= 1'b0;
      fill_pend       = 1'b0;
      prev_spill      = 1'b0;
      act_prev_rank_valid = 1'b0;
      act_seen        = 1'b0;
      fwd_outstanding = 0;
      ret_q.delete();
      wexp_q.delete();
      credit_q.delete();
      for (int k = 0; k < ROB_DEPTH; k++) slot_busy[k] = 1'b0;
      foreach (versions[line]) begin
        versions[line].delete();
        versions[line].push_back(dram[line]);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        tb_open[b]  = 1'b0;
        tb_ahead[b] = 1'b0;
      end
      for (int e = 0; e < WQ_DEPTH; e++) begin
        sh_mask[e] = '0;
        sh_fill_wait[e] = 1'b0;
        sh_poison[e] = 1'b0;
        sh_alloc[e] = 1'b0;
      end
      scrub_pend.delete();
      scrub_rd_valid <= 1'b0;
      scrub_wr_valid <= 1'b0;
      scrub_rd_since = -1;
      scrub_wr_since = -1;

      // The next read and write are offered from the first cycle after reset.
      if (!rd_cur_valid && rd_q.size() != 0) begin
        rd_cur       = rd_q.pop_front();
        rd_cur_slot  = 0;
        rd_cur_valid = 1'b1;
      end
      if (!wr_cur_valid && wr_q.size() != 0) begin
        wr_cur       = wr_q.pop_front();
        wr_cur_valid = 1'b1;
      end
      rd_ins_valid <= rd_cur_valid;
      wr_ins_valid <= wr_cur_valid;
      if (rd_cur_valid) begin
        tmc_rd_ins_t r;
        r          = '0;
        r.slot     = ROB_IDX_W'(rd_cur_slot);
        r.req.qos  = rd_cur.qos;
        r.req.port = rd_cur.port;
        r.req.line = rd_cur.line;
        r.req.addr = decode(rd_cur.line);
        rd_ins <= r;
      end
      if (wr_cur_valid) begin
        tmc_req_t w;
        w      = '0;
        w.qos  = wr_cur.qos;
        w.port = wr_cur.port;
        w.line = wr_cur.line;
        w.addr = decode(wr_cur.line);
        wr_ins      <= w;
        wr_ins_data <= wr_cur.data;
        wr_ins_mask <= wr_cur.mask;
      end
    end else begin
      cycle <= cycle + 1;

      // status outputs against the requests the testbench knows are queued
      if (!fence) begin
        logic [MAX_RANKS-1:0] queued;
        queued = ranks_queued();
        if (rank_pending != queued) begin
          fail($sformatf("rank pending %b, queued requests on ranks %b", rank_pending, queued));
        end
        if (sched_idle && (queued != '0 || fwd_outstanding != 0)) fail("idle with requests queued");
      end

      // fill of the cycle that ended, before the insert of that cycle
      if (fill_valid) begin
        int e;
        e = int'(fill_idx);
        if (!fence) begin
          for (int k = 0; k < MASK_W; k++) begin
            if (!sh_mask[e][k]) sh_data[e][8*k+:8] = fill_data[8*k+:8];
          end
          sh_mask[e] = '1;
          sh_poison[e] = fill_ue;
        end
        sh_fill_wait[e] = 1'b0;
      end

      // read insert
      if (rd_ins_valid && rq_ready) begin
        touch(rd_cur.line);
        slot_busy[rd_cur_slot]      = 1'b1;
        slot_issued[rd_cur_slot]    = 1'b0;
        slot_port[rd_cur_slot]      = rd_cur.port;
        slot_line[rd_cur_slot]      = rd_cur.line;
        slot_minver[rd_cur_slot]    = versions[longint'(rd_cur.line)].size() - 1;
        slot_ins_cycle[rd_cur_slot] = cycle;
        slot_seq[rd_cur_slot]       = n_rd_acc;
        rd_cur_valid = 1'b0;
        n_rd_acc++;
        if (!rd_ins.req.wq_hit && wr_ins_valid && wr_ins_ready && wr_cur.line == rd_cur.line) begin
          n_same_tie++;
        end
        if (!rd_ins.req.wq_hit && prev_wr_acc && prev_wr_line == rd_cur.line) n_prev_tie++;
      end

      // write insert
      if (wr_ins_valid && !wr_ins_ready && wr_ins.wq_hit && u_sched.u_wq.inflight_r[wr_ins.wq_idx]) begin
        n_closed_wait++;
      end
      if (wr_ins_valid && wr_ins_ready) begin
        longint line;
        line = longint'(wr_cur.line);
        touch(wr_cur.line);
        if (wbuf_ins_valid) begin
          int e;
          e = int'(wbuf_ins_idx);
          versions[line].push_back(merge(versions[line][$], wr_cur.data, wr_cur.mask));
          if (wbuf_ins_merge) begin
            if (sh_line[e] != wr_cur.line) fail($sformatf("write merged into entry %0d of another line", e));
            sh_data[e] = merge(sh_data[e], wr_cur.data, wr_cur.mask);
            sh_mask[e] = sh_mask[e] | wr_cur.mask;
            n_wr_merge++;
          end else begin
            for (int k = 0; k < WQ_DEPTH; k++) begin
              if (wq_pending[k] && wq_line[k] == wr_cur.line) begin
                fail($sformatf("new entry %0d while entry %0d of the line is unissued", e, k));
              end
            end
            sh_data[e] = merge(sh_data[e], wr_cur.data, wr_cur.mask);
            sh_mask[e] = wr_cur.mask;
            sh_line[e] = wr_cur.line;
            sh_poison[e] = 1'b0;
            sh_fill_wait[e] = 1'b0;
            sh_port[e] = wr_cur.port;
            sh_scrub[e] = 1'b0;
            sh_alloc[e] = 1'b1;
            sh_wr_issued[e] = 1'b0;
            sh_free_at[e] = 64'h7FFF_FFFF_FFFF_FFFF;
            sh_ins_cycle[e] = cycle;
            if (wr_ins.wq_hit) n_stale_hit++;
          end
        end else if (!fence) begin
          fail("write accepted without a write buffer insert");
        end else begin
          n_discard++;
        end
        wr_cur_valid = 1'b0;
        n_wr_acc++;
      end
      prev_wr_acc  = wr_ins_valid && wr_ins_ready;
      prev_wr_line = wr_cur.line;

      // scrub read insert, in a cycle without a host read insert
      if (scrub_rd_valid && scrub_rd_ready) begin
        if (rd_ins_valid && rq_ready) fail("scrub read taken beside a host read");
        touch(scrub_rd.line);
        scrub_pend.push_back(scrub_rd.line);
        void'(scrub_rd_q.pop_front());
        scrub_rd_taken_at = cycle;
        scrub_rd_wait = cycle - scrub_rd_since;
        scrub_rd_since = -1;
      end

      // scrub write-back: dropped exactly when a write entry holds the line
      if (wbuf_ins_scrub && !(scrub_wr_valid && scrub_wr_ready && !scrub_wr_drop)) begin
        fail("write buffer told to take scrub data without a scrub insert");
      end
      if (scrub_wr_valid && scrub_wr_ready) begin
        bit expect_drop;
        expect_drop = fence || wq_holds(scrub_wr.line);
        if (wr_ins_valid && wr_ins_ready) fail("scrub write taken beside a host write");
        if (scrub_wr_drop != expect_drop) begin
          fail($sformatf("scrub write of line %h %s, expected %s", scrub_wr.line,
                         scrub_wr_drop ? "dropped" : "taken", expect_drop ? "a drop" : "an insert"));
        end
        if (scrub_wr_drop) begin
          n_scrub_drop++;
        end else if (!wbuf_ins_valid || wbuf_ins_merge || !wbuf_ins_scrub) begin
          fail("scrub write taken without a write buffer insert of its own");
        end else begin
          int e;
          longint line;
          e = int'(wbuf_ins_idx);
          line = longint'(scrub_wr.line);
          touch(scrub_wr.line);
          versions[line].push_back(scrub_wr_data);
          sh_data[e] = scrub_wr_data;
          sh_mask[e] = '1;
          sh_line[e] = scrub_wr.line;
          sh_poison[e] = 1'b0;
          sh_fill_wait[e] = 1'b0;
          sh_port[e] = '0;
          sh_scrub[e] = 1'b1;
          sh_alloc[e] = 1'b1;
          sh_wr_issued[e] = 1'b0;
          sh_free_at[e] = 64'h7FFF_FFFF_FFFF_FFFF;
          sh_ins_cycle[e] = cycle;
          n_scrub_wr++;
        end
        void'(scrub_wr_q.pop_front());
        scrub_wr_taken_at = cycle;
        scrub_wr_wait = cycle - scrub_wr_since;
        scrub_wr_since = -1;
      end

      // One entry of each queue is kept for the scrubber, so host requests hold at most
      // RQ_DEPTH - 1 read and WQ_DEPTH - 1 write entries.
      if (!fence) begin
        int host_rd;
        int host_wr;
        host_rd = 0;
        host_wr = 0;
        for (int k = 0; k < ROB_DEPTH; k++) host_rd += int'(slot_busy[k] && !slot_issued[k]);
        for (int e = 0; e < WQ_DEPTH; e++) begin
          host_wr += int'(sh_alloc[e] && !sh_scrub[e] && cycle < sh_free_at[e]);
        end
        if (host_rd > RQ_DEPTH - 1 && !host_rd_over) begin
          fail($sformatf("host reads hold %0d read queue entries", host_rd));
          host_rd_over = 1'b1;
        end
        if (host_wr > WQ_DEPTH - 1 && !host_wr_over) begin
          fail($sformatf("host writes hold %0d write queue entries", host_wr));
          host_wr_over = 1'b1;
        end
      end

      // commands and write buffer reads of the cycle
      check_issue();
      if (close_watch) check_close();

      // write buffer output
      if (wline_valid) begin
        wexp_t x;
        if (wexp_q.size() == 0) begin
          fail("write buffer output with nothing expected");
        end else begin
          x = wexp_q.pop_front();
          if (x.due != cycle) fail($sformatf("write buffer output at %0d, expected at %0d", cycle, x.due));
          if (x.fwd != wline_fwd) fail("write buffer output of the wrong kind");
          if (x.data != wline_data) fail($sformatf("write buffer data of entry %0d differs", x.idx));
          if (x.poison != wline_poison) fail($sformatf("write buffer poison of entry %0d differs", x.idx));
          if (x.fwd) begin
            if (int'(wline_slot) != x.slot) fail("forward slot differs");
            check_read(x.slot, wline_data, "forward");
            complete_read(x.slot, 1);
            credit_q.push_back(cycle + longint'($urandom_range(credit_delay, 1)));
          end
        end
      end else if (wexp_q.size() != 0 && wexp_q[0].due <= cycle) begin
        fail("write buffer output missing");
        void'(wexp_q.pop_front());
      end

      // error completions
      if (err_valid && err_ready) begin
        int s;
        s = int'(err_slot);
        if (!fence) fail("error completion without the fence");
        if (slot_issued[s]) fail($sformatf("error completion for slot %0d already issued", s));
        complete_read(s, 2);
        n_err_done++;
      end

      // forward credits back from the reorder buffer
      fwd_credit <= 1'b0;
      if (credit_q.size() != 0 && credit_q[0] <= cycle) begin
        void'(credit_q.pop_front());
        fwd_credit <= 1'b1;
        fwd_outstanding--;
      end

      // DRAM returns, one per cycle in issue order
      fill_valid <= 1'b0;
      if (ret_q.size() != 0 && ret_q[0].due <= cycle) begin
        ret_t r;
        r = ret_q.pop_front();
        if (r.scrub) begin
          // the scrubber's decode is outside the scheduler
        end else if (!r.rmw) begin
          if (!fence) begin
            if (!r.poison) check_read(r.idx, r.data, "DRAM read");
            complete_read(r.idx, 0);
          end else begin
            complete_read(r.idx, 3);
          end
        end else begin
          logic ue;
          ue = r.poison || ($urandom_range(99) < ue_pct);
          fill_valid <= 1'b1;
          fill_idx   <= WQ_IDX_W'(r.idx);
          fill_ue    <= ue;
          fill_data  <= r.data;
        end
      end

      // With maint_keep set the request stays up for that many cycles after its acknowledge,
      // as it does behind the subchannel's request register and the source's own delay.
      if (maint_ack) begin
        n_maint_ack++;
        last_ack_cycle = cycle;
        if (!issue[1].cmd.valid || issue[1].cmd.cmd != maint.cmd || issue[1].cmd.rank != maint.rank) begin
          fail("maintenance acknowledge without its command");
        end
        if (maint_keep == 0) maint.valid <= 1'b0;
        else maint_left = maint_keep;
      end else if (maint_left > 0) begin
        maint_left--;
        if (maint_left == 0) maint.valid <= 1'b0;
      end

      // snapshot for the lookups offered in the next cycle
      snap_wq_line    = wq_line;
      snap_wq_pending = wq_pending;
      snap_bank_open  = bank_open;
      snap_bank_row   = bank_row;

      // offer the next read
      if (!rd_cur_valid && rd_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
        int s;
        s = free_slot();
        if (s >= 0) begin
          rd_cur = rd_q.pop_front();
          rd_cur_slot = s;
          rd_cur_valid = 1'b1;
        end
      end
      rd_ins_valid <= rd_cur_valid;
      if (rd_cur_valid) begin
        tmc_rd_ins_t r;
        r = '0;
        r.slot = ROB_IDX_W'(rd_cur_slot);
        r.req.qos  = rd_cur.qos;
        r.req.port = rd_cur.port;
        r.req.line = rd_cur.line;
        r.req.addr = decode(rd_cur.line);
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (snap_wq_pending[k] && snap_wq_line[k] == rd_cur.line) begin
            r.req.wq_hit = 1'b1;
            r.req.wq_idx = WQ_IDX_W'(k);
          end
        end
        r.req.row_hit = snap_bank_open[bank_index(r.req.addr)] &&
          snap_bank_row[bank_index(r.req.addr)] == r.req.addr.row;
        rd_ins <= r;
      end

      // offer the next write
      if (!wr_cur_valid && wr_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
        wr_cur = wr_q.pop_front();
        wr_cur_valid = 1'b1;
      end
      wr_ins_valid <= wr_cur_valid;
      if (wr_cur_valid) begin
        tmc_req_t w;
        w = '0;
        w.qos  = wr_cur.qos;
        w.port = wr_cur.port;
        w.line = wr_cur.line;
        w.addr = decode(wr_cur.line);
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (snap_wq_pending[k] && snap_wq_line[k] == wr_cur.line) begin
            w.wq_hit = 1'b1;
            w.wq_idx = WQ_IDX_W'(k);
          end
        end
        w.row_hit = snap_bank_open[bank_index(w.addr)] &&
          snap_bank_row[bank_index(w.addr)] == w.addr.row;
        wr_ins      <= w;
        wr_ins_data <= wr_cur.data;
        wr_ins_mask <= wr_cur.mask;
      end

      // Scrub requests carry no lookup. A write-back carries the line as DRAM holds it now, and
      // none is offered for a poisoned line, as the scrubber writes back only corrected data.
      scrub_rd_valid <= scrub_rd_q.size() != 0;
      if (scrub_rd_q.size() != 0 && scrub_rd_since < 0) scrub_rd_since = cycle + 1;
      if (scrub_rd_q.size() != 0) begin
        tmc_req_t q;
        q      = '0;
        q.line = scrub_rd_q[0];
        q.addr = decode(scrub_rd_q[0]);
        scrub_rd <= q;
      end
      while (scrub_wr_q.size() != 0 && dram_poison.exists(longint'(scrub_wr_q[0])) &&
             dram_poison[longint'(scrub_wr_q[0])]) begin
        void'(scrub_wr_q.pop_front());
      end
      scrub_wr_valid <= scrub_wr_q.size() != 0;
      if (scrub_wr_q.size() != 0 && scrub_wr_since < 0) scrub_wr_since = cycle + 1;
      if (scrub_wr_q.size() != 0) begin
        tmc_req_t q;
        q      = '0;
        q.line = scrub_wr_q[0];
        q.addr = decode(scrub_wr_q[0]);
        touch(scrub_wr_q[0]);
        scrub_wr      <= q;
        scrub_wr_data <= dram[longint'(scrub_wr_q[0])];
      end

      err_ready <= $urandom_range(99) < err_ready_pct;

      if (cycle > max_cycles || (idle_deadline != 0 && cycle > idle_deadline)) begin
        dump_state();
        if (cycle > max_cycles) begin
          $display("TEST FAILED: watchdog at cycle %0d (reads busy %0d, rq %0d, wq %0d)", cycle,
                   reads_busy(), rd_q.size(), wr_q.size());
        end else begin
          $display("TEST FAILED: not idle after %0d cycles (reads busy %0d, wq %b)", idle_limit,
                   reads_busy(), wq_pending);
        end
        $fatal(1);
      end
    end
  end

  // Row-hit bits must match the bank table of two cycles back, which the broadcast has reached.
  bit               open_h1[NUM_BANKS];
  bit               open_h2[NUM_BANKS];
  logic [ROW_W-1:0] row_h1[NUM_BANKS];
  logic [ROW_W-1:0] row_h2[NUM_BANKS];

  always @(posedge clk) begin
    if (rst_n && cycle > 4) begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (u_sched.u_rq.valid_r[e] && !u_sched.u_rq.tied_r[e]) begin
          logic [BANK_IDX_W-1:0] b;
          logic hit;
          b = bank_index(u_sched.u_rq.addr_r[e]);
          hit = open_h2[b] && row_h2[b] == u_sched.u_rq.addr_r[e].row;
          if (u_sched.u_rq.hit_r[e] != hit) fail($sformatf("row-hit bit of read entry %0d is stale", e));
        end
      end
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (u_sched.u_wq.valid_r[e] && u_sched.u_wq.pending_r[e]) begin
          logic [BANK_IDX_W-1:0] b;
          logic hit;
          b = bank_index(u_sched.u_wq.addr_r[e]);
          hit = open_h2[b] && row_h2[b] == u_sched.u_wq.addr_r[e].row;
          if (u_sched.u_wq.hit_r[e] != hit) fail($sformatf("row-hit bit of write entry %0d is stale", e));
        end
      end
    end
  end

  always @(posedge clk) begin
    #1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_h2[b] = open_h1[b];
      row_h2[b]  = row_h1[b];
      open_h1[b] = tb_open[b];
      row_h1[b]  = tb_row[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // maintenance and ACT gate drivers for the random tests
  always @(posedge clk) begin
    if (!rst_n) begin
      maint <= '0;
      gate  <= '0;
    end else begin
      if (maint_pct > 0 && !maint.valid && !maint_ack && $urandom_range(999) < maint_pct) begin
        tmc_maint_req_t m;
        m = '0;
        m.valid = 1'b1;
        m.rank  = RANK_W'($urandom_range(MAX_RANKS - 1));
        m.ba    = BA_W'($urandom);
        case ($urandom_range(4))
          0: begin m.cmd = CMD_REFAB; m.drain = 1'b1; end
          1: begin m.cmd = CMD_RFMAB; m.drain = 1'b1; end
          2: begin m.cmd = CMD_REFSB; m.drain = 1'b1; end
          3: begin m.cmd = CMD_PREAB; m.block_act = 1'b1; end
          default: begin m.cmd = CMD_MRR; m.mra = 8'h2A; end
        endcase
        maint <= m;
      end
      if (block_pct > 0 && $urandom_range(99) < block_pct) begin
        gate.act_block <= MAX_RANKS'($urandom);
      end else if (block_pct > 0 && $urandom_range(99) < 20) begin
        gate.act_block <= '0;
      end
      // every other gate at random, each open most of the time
      if (gate_pct > 0 && $urandom_range(99) < gate_pct) begin
        case ($urandom_range(3))
          0: gate.rd_block <= MAX_RANKS'(1 << $urandom_range(MAX_RANKS - 1));
          1: gate.wr_block <= MAX_RANKS'(1 << $urandom_range(MAX_RANKS - 1));
          2: gate.bank_act_block <= NUM_BANKS'(1) << $urandom_range(7);
          default: gate.port_act_block <= NUM_PORTS'(1 << $urandom_range(NUM_PORTS - 1));
        endcase
      end else if (gate_pct > 0 && $urandom_range(99) < 25) begin
        gate.rd_block       <= '0;
        gate.wr_block       <= '0;
        gate.bank_act_block <= '0;
        gate.port_act_block <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // stimulus helpers
  task automatic push_read(logic [LINE_ADDR_W-1:0] line, int qos = 0, int port = 0);
    rd_q.push_back('{line: line, qos: QOS_W'(qos), port: PORT_W'(port)});
    rd_pushed++;
  endtask

  task automatic push_write(logic [LINE_ADDR_W-1:0] line, logic [MASK_W-1:0] mask = '1, int qos = 0,
                            int port = 0);
    wr_q.push_back('{line: line, qos: QOS_W'(qos), data: rand_data(), mask: mask,
                     port: PORT_W'(port)});
  endtask

  // a pushed read (numbered from 0 in push order) has completed
  function automatic bit read_done(longint seq);
    return seq_latency.exists(seq);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // The engine watches the deadline, so that the state dump is expanded once in the model
  // rather than at every call of this task.
  task automatic wait_idle(longint limit = 100000);
    idle_limit    = limit;
    idle_deadline = cycle + limit;
    while (rd_q.size() != 0 || wr_q.size() != 0 || rd_cur_valid || wr_cur_valid ||
           reads_busy() != 0 || wq_pending != '0 || ret_q.size() != 0 || wexp_q.size() != 0 ||
           fill_valid || scrub_rd_q.size() != 0 || scrub_wr_q.size() != 0 ||
           scrub_pend.size() != 0 || scrub_rd_valid || scrub_wr_valid) begin
      @(posedge clk);
    end
    idle_deadline = 0;
    for (int k = 0; k < credit_delay + 8 && !sched_idle; k++) @(posedge clk);
    if (!sched_idle && !fence) fail("scheduler not idle with nothing queued");
  endtask

  // every written line holds its last version in DRAM
  task automatic final_check();
    foreach (versions[line]) begin
      if (!dram.exists(line)) begin
        fail($sformatf("line %h never reached DRAM", line));
      end else if (dram[line] != versions[line][$] && !dram_poison[line]) begin
        fail($sformatf("line %h holds a stale version in DRAM", line));
      end
    end
  endtask

  function automatic logic [LINE_ADDR_W-1:0] pick_line(int banks, int rows, int cols);
    int b;
    b = $urandom_range(banks - 1);
    return compose(b / 32, (b / 4) % 8, b % 4, $urandom_range(rows - 1), $urandom_range(cols - 1));
  endfunction

  function automatic logic [MASK_W-1:0] rand_mask(int partial_pct);
    logic [MASK_W-1:0] m;
    if ($urandom_range(99) >= partial_pct) return '1;
    case ($urandom_range(3))
      0: m = {32'h0, 32'hFFFF_FFFF};
      1: m = {32'hFFFF_FFFF, 32'h0};
      2: m = 64'(1) << $urandom_range(63);
      default: m = {$urandom, $urandom};
    endcase
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // tests
  task automatic test_basic();
    for (int i = 0; i < 16; i++) push_write(compose(0, i % 8, i % 4, 3, i));
    wait_idle();
    for (int i = 0; i < 16; i++) push_read(compose(0, i % 8, i % 4, 3, i));
    for (int i = 0; i < 8; i++) push_read(compose(1, i, 0, 9, i));
    wait_idle();
    if (n_rd_done != 24 || n_wr_cmd != 16) fail("basic counts differ");
  endtask

  task automatic test_random(int ops);
    int rd_pct;
    int partial_pct;
    int banks;
    int rows;
    int cols;
    rd_pct      = 60;
    partial_pct = 20;
    banks       = 8;
    rows        = 4;
    cols        = 8;
    void'($value$plusargs("rd_pct=%d", rd_pct));
    void'($value$plusargs("partial_pct=%d", partial_pct));
    void'($value$plusargs("banks=%d", banks));
    void'($value$plusargs("rows=%d", rows));
    void'($value$plusargs("cols=%d", cols));
    for (int i = 0; i < ops; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = pick_line(banks, rows, cols);
      if ($urandom_range(99) < rd_pct) push_read(line, $urandom_range(3), $urandom_range(3));
      else push_write(line, rand_mask(partial_pct), $urandom_range(3), $urandom_range(3));
      if ($urandom_range(99) < scrub_pct) begin
        if ($urandom_range(1) == 0) scrub_rd_q.push_back(pick_line(banks, rows, cols));
        else scrub_wr_q.push_back(pick_line(banks, rows, cols));
      end
      if (rd_q.size() > 48 || wr_q.size() > 48) wait_cycles($urandom_range(30));
    end
    wait_idle(max_cycles);
    maint_pct = 0;
    block_pct = 0;
    gate_pct  = 0;
    gate <= '0;
    wait_cycles(50);
    if (n_fwd == 0 || n_rmw == 0) $display("note: forwards %0d, RMW reads %0d", n_fwd, n_rmw);
  endtask

  // Random traffic on the engine's masks with the read-soon check on. A WR holds the reads of
  // its rank back for CWL + 8 + tWTR, past the first cycle in which the engine has seen it, so
  // some bits must stay clear with no command in the previous cycle to clear them.
  task automatic test_rd_soon_exact(int ops);
    soon_check = 1'b1;
    test_random(ops);
    soon_check = 1'b0;
    $display("read-soon bits of open banks compared %0d, not soon %0d with no command to the rank in the previous cycle, cleared by the correction %0d",
             n_soon_open, n_soon_held, n_soon_corrected);
    if (n_soon_held == 0) fail("no open bank was held back by a command older than the previous cycle");
    if (n_soon_corrected == 0) fail("no open bank was held back by a command of the previous cycle alone");
  endtask

  // finding 1: a read tied to an entry that a write batch issues must read DRAM
  task automatic test_f1_tie();
    logic [LINE_ADDR_W-1:0] a;
    a = compose(0, 1, 1, 5, 3);
    cfg.wq_lwm = '0;
    cfg.max_batch = 8'd255;
    for (int i = 0; i < 4; i++) push_write(compose(0, 1, 1, 5, 3 + i));
    wait_cycles(1);
    while (!u_sched.write_mode_r) @(posedge clk);
    push_read(a);
    wait_cycles(2);
    for (int i = 0; i < 8; i++) push_write(compose(0, 2, 2, 7, i));
    wait_idle();
    if (seq_path[0] != 0) fail("the tied read was not served from DRAM");
    if (n_fwd != 0) fail("a forward was issued from a write that had already issued");
  endtask

  // finding 3: forwards only with a forward-buffer credit, beside a streaming reader
  task automatic test_f3_credit();
    credit_delay = 40;
    for (int i = 0; i < 24; i++) push_write(compose(0, i % 8, 0, 2, i));
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 24; i++) begin
        push_read(compose(1, i % 8, 1, 4, i));
        if (i % 2 == 0) push_read(compose(0, i % 8, 0, 2, i));
      end
    end
    wait_idle();
    if (n_fwd < 8) fail($sformatf("only %0d forwards were exercised", n_fwd));
  endtask

  // finding 4: narrow-write flood, one reader bounded by the age cap
  task automatic test_f4_aged_read();
    longint lat;
    for (int i = 0; i < 400; i++) begin
      push_write(compose(0, i % 8, i % 4, 1 + (i / 32) % 4, i % 32), 64'hFF << (8 * (i % 8)));
    end
    wait_cycles(80);
    if (!u_sched.write_mode_r) fail("no write batch running under the flood");
    push_read(compose(1, 3, 3, 11, 5));
    wait_idle();
    lat = seq_latency[0];
    $display("aged read latency %0d cycles (age cap %0d)", lat, cfg.age_cap);
    if (lat > longint'(cfg.age_cap) + 60) fail("read latency not bounded by the age cap");
  endtask

  // finding 5: back-to-back half-line writes to one line with read-back
  task automatic test_f5_merge();
    logic [LINE_ADDR_W-1:0] l;
    l = compose(0, 4, 2, 6, 9);
    for (int i = 0; i < 60; i++) begin
      push_write(l, i % 2 == 0 ? {32'h0, 32'hFFFF_FFFF} : {32'hFFFF_FFFF, 32'h0});
      if (i % 5 == 0) push_read(l);
    end
    wait_idle();
    if (n_closed_wait == 0) fail("no write waited for a closed entry");
  endtask

  // finding 6: closed and adaptive page policies keep the row-hit bits right
  task automatic test_f6_page(tmc_page_e policy);
    cfg.page_policy = policy;
    for (int i = 0; i < 400; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = pick_line(4, 3, 4);
      if ($urandom_range(99) < 60) push_read(line);
      else push_write(line);
    end
    wait_idle();
    if (n_auto_pre == 0) fail("no auto-precharge issued");
  endtask

  // second review case 5: a row-hit stream does not starve an aged miss to the same bank
  task automatic test_c5_stream();
    longint lat;
    // Reads of one bank group every two cycles, and a tRTP longer than their spacing, so only
    // the column block lets the PRE through.
    tim.t_ccd_l = 16;
    tim.t_rtp = 24;
    push_read(compose(0, 0, 0, 1, 0));
    wait_idle();
    push_read(compose(0, 0, 0, 2, 0));
    for (int i = 0; i < 1500; i++) push_read(compose(0, 0, 0, 1, i % 128));
    wait_idle();
    lat = seq_latency[1];
    $display("miss latency %0d cycles behind the hit stream (age cap %0d)", lat, cfg.age_cap);
    if (lat > longint'(cfg.age_cap) + 80) fail("aged miss not bounded behind the hit stream");
  endtask

  // A granted request that stays up for two more cycles is served once. A different command to
  // the same rank goes out right behind it.
  task automatic test_maint_hold();
    int acks;
    maint_keep = 2;
    for (int k = 0; k < 4; k++) begin
      acks = int'(n_maint_ack);
      maint <= '{valid: 1'b1, cmd: CMD_PREAB, rank: 1'(k % 2), ba: '0, mra: '0, mrd: '0,
                 drain: 1'b0, block_act: 1'b1};
      wait_cycles(1);
      while (maint.valid) @(posedge clk);
      wait_cycles(4);
      if (int'(n_maint_ack) != acks + 1) begin
        fail($sformatf("PREab request held for two cycles after its grant served %0d times",
                       int'(n_maint_ack) - acks));
      end
    end
    maint_keep = 0;
    maint <= '{valid: 1'b1, cmd: CMD_MRR, rank: 1'b1, ba: '0, mra: 8'h2D, mrd: '0, drain: 1'b0,
               block_act: 1'b0};
    wait_cycles(1);
    while (maint.valid) @(posedge clk);
    if (n_maint_ack != 5) fail($sformatf("%0d maintenance acknowledges, expected 5", n_maint_ack));
    wait_idle();
  endtask

  // The gate for one more ACT keeps a rank from taking ACTs in back-to-back cycles, and the
  // other rank is not affected.
  task automatic test_gate_next();
    int pairs;
    gate.act_block_next <= 2'b01;
    for (int i = 0; i < 16; i++) push_read(compose(0, i % 8, i / 8, 6, i));
    for (int i = 0; i < 16; i++) push_read(compose(1, i % 8, i / 8, 6, i));
    wait_idle();
    gate.act_block_next <= 2'b00;
    pairs = n_act_pairs;
    if (pairs == 0) fail("no back-to-back ACTs to rank 1 beside the gate of rank 0");
    for (int i = 0; i < 16; i++) push_read(compose(0, i % 8, i / 8, 7, i));
    wait_idle();
    if (n_act_pairs == pairs) fail("no back-to-back ACTs to rank 0 once its gate opened");
  endtask

  // maintenance port and ACT gate
  task automatic test_maint();
    // open banks of rank 0, then a drained REFab
    for (int i = 0; i < 8; i++) push_read(compose(0, i, 0, 3, i));
    wait_idle();
    if (bank_open == '0) fail("no bank open before the drain");
    maint <= '{valid: 1'b1, cmd: CMD_REFAB, rank: 1'b0, ba: '0, mra: '0, mrd: '0, drain: 1'b1,
               block_act: 1'b0};
    wait_cycles(1);
    for (int i = 0; i < 8; i++) push_read(compose(0, i, 1, 4, i));
    while (maint.valid) @(posedge clk);
    if (last_slot1_cmd != CMD_REFAB) fail("REFab not issued for the request");
    wait_idle();

    // same-bank refresh with a drain
    maint <= '{valid: 1'b1, cmd: CMD_REFSB, rank: 1'b0, ba: 2'd1, mra: '0, mrd: '0, drain: 1'b1,
               block_act: 1'b0};
    wait_cycles(1);
    while (maint.valid) @(posedge clk);

    // block-ACT holds ACTs of the rank while the request waits
    maint <= '{valid: 1'b1, cmd: CMD_MRR, rank: 1'b1, ba: '0, mra: 8'h2D, mrd: '0, drain: 1'b0,
               block_act: 1'b1};
    gate.act_block <= 2'b01;
    for (int i = 0; i < 8; i++) push_read(compose(1, i, 2, 5, i));
    for (int i = 0; i < 8; i++) push_read(compose(0, i, 3, 5, i));
    wait_cycles(1);
    while (maint.valid) @(posedge clk);
    wait_cycles(40);
    gate.act_block <= 2'b00;
    wait_idle();
    if (n_maint_ack != 3) fail($sformatf("%0d maintenance acknowledges, expected 3", n_maint_ack));
  endtask

  // second review case 1: stale lookups and same- and previous-cycle write inserts
  task automatic test_ins_race();
    cfg.wq_hwm = 2;
    cfg.wq_lwm = 0;
    // writes that meet an entry while its WR issues
    for (int i = 0; i < 30; i++) push_write(compose(1, 5, 3, 9, 4));
    wait_idle();
    for (int r = 0; r < 40; r++) begin
      logic [LINE_ADDR_W-1:0] l;
      l = compose(0, r % 8, r % 4, 2, r % 6);
      push_write(l, {32'h0, 32'hFFFF_FFFF});
      push_write(l, {32'hFFFF_FFFF, 32'h0});
      push_read(l);
      wait_cycles(1);
      push_read(l);
      push_write(l);
      wait_cycles($urandom_range(6));
    end
    wait_idle();
    $display("stale hits %0d, closed waits %0d, same-cycle ties %0d, previous-cycle ties %0d, merges %0d",
             n_stale_hit, n_closed_wait, n_same_tie, n_prev_tie, n_wr_merge);
    if (n_stale_hit == 0 || n_wr_merge == 0 || n_closed_wait == 0 || n_same_tie == 0 ||
        n_prev_tie == 0) begin
      fail("insert races not exercised");
    end
  endtask

  // resets in mid-traffic, with an insert offered in the first cycle after each
  task automatic test_reset();
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 300; i++) begin
        logic [LINE_ADDR_W-1:0] line;
        line = pick_line(8, 4, 8);
        if ($urandom_range(99) < 50) push_read(line);
        else push_write(line, rand_mask(30));
      end
      wait_cycles(100 + $urandom_range(100));
      push_read(pick_line(8, 4, 8));
      push_write(pick_line(8, 4, 8));
      rst_n <= 1'b0;
      wait_cycles(3);
      rst_n <= 1'b1;
      wait_cycles(1);
      if (wq_pending != '0 || bank_open != '0) fail("queue or bank state left after reset");
      if (!rd_ins_valid || !wr_ins_valid) fail("no read and write offered in the first cycle after reset");
      if (!rq_ready || !wr_ins_ready) fail("an empty queue refused an insert in the first cycle after reset");
    end
    wait_idle();
  endtask

  // wait until every listed read has completed
  task automatic wait_reads(longint first, int count, int limit, string what);
    longint start;
    bit all_done;
    start = cycle;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      for (int i = 0; i < count; i++) all_done &= read_done(first + i);
      if (cycle - start > limit) begin
        fail($sformatf("%s: reads %0d to %0d not done after %0d cycles", what, first,
                       first + count - 1, limit));
        return;
      end
    end while (!all_done);
  endtask

  function automatic int reads_done(longint first, int count);
    int n;
    n = 0;
    for (int i = 0; i < count; i++) n += int'(read_done(first + i));
    return n;
  endfunction

  // Each gate stops exactly its own commands: the blocked requests wait while the others of the
  // same kind go on, and all of them finish once the gate opens.
  task automatic test_gate();
    longint first;
    longint wr_before;
    cfg.idle_timer = 16'd4;

    // read gate of rank 0
    gate.rd_block <= 2'b01;
    first = rd_pushed;
    for (int i = 0; i < 8; i++) push_read(compose(0, i, 1, 3, i));
    for (int i = 0; i < 8; i++) push_read(compose(1, i, 1, 3, i));
    wait_reads(first + 8, 8, 2000, "rank 1 reads beside the rank 0 read gate");
    wait_cycles(50);
    if (reads_done(first, 8) != 0) fail("a rank 0 read completed through its gate");
    gate.rd_block <= 2'b00;
    wait_idle();

    // write gate of rank 1, with a batch started by the empty read queue
    gate.wr_block <= 2'b10;
    wr_before = n_wr_cmd;
    for (int i = 0; i < 8; i++) push_write(compose(1, i, 2, 4, i));
    for (int i = 0; i < 8; i++) push_write(compose(0, i, 2, 4, i));
    for (int k = 0; k < 2000 && n_wr_cmd - wr_before < 8; k++) @(posedge clk);
    wait_cycles(50);
    if (n_wr_cmd - wr_before != 8) begin
      fail($sformatf("%0d writes issued beside the rank 1 write gate, expected the 8 of rank 0",
                     n_wr_cmd - wr_before));
    end
    gate.wr_block <= 2'b00;
    wait_idle();

    // ACT gate of rank 1
    gate.act_block <= 2'b10;
    first = rd_pushed;
    for (int i = 0; i < 8; i++) push_read(compose(1, i, 3, 6, i));
    for (int i = 0; i < 8; i++) push_read(compose(0, i, 3, 6, i));
    wait_reads(first + 8, 8, 2000, "rank 0 reads beside the rank 1 ACT gate");
    wait_cycles(50);
    if (reads_done(first, 8) != 0) fail("a rank 1 read completed through its ACT gate");
    gate.act_block <= 2'b00;
    wait_idle();

    // ACT gate of one bank (rank 0, bank group 2, bank 1)
    gate.bank_act_block <= NUM_BANKS'(1) << 9;
    first = rd_pushed;
    for (int i = 0; i < 4; i++) push_read(compose(0, 2, 1, 7 + i, i));
    for (int i = 0; i < 4; i++) push_read(compose(0, 2, 2, 7 + i, i));
    for (int i = 0; i < 4; i++) push_read(compose(1, 2, 1, 7 + i, i));
    wait_reads(first + 4, 8, 3000, "reads of other banks beside one bank's ACT gate");
    wait_cycles(50);
    if (reads_done(first, 4) != 0) fail("a read of the gated bank completed");
    gate.bank_act_block <= '0;
    wait_idle();
    cfg.idle_timer = 16'd64;
  endtask

  // A throttled port gets no ACT, but its row hits still issue, and other ports go on.
  task automatic test_port_throttle();
    longint first;
    longint wr_before;
    cfg.idle_timer = 16'd60000;
    push_read(compose(0, 3, 2, 5, 0), 0, 1);
    wait_idle();
    if (!bank_open[14] || bank_row[14] != 5) fail("the row for the hits is not open");

    // reads: hits and misses of port 2, misses of port 1
    gate.port_act_block <= 4'b0100;
    first = rd_pushed;
    for (int i = 0; i < 8; i++) push_read(compose(0, 3, 2, 5, 1 + i), 0, 2);
    for (int i = 0; i < 4; i++) push_read(compose(0, 5, i, 9, i), 0, 2);
    for (int i = 0; i < 4; i++) push_read(compose(1, 5, i, 9, i), 0, 1);
    wait_reads(first, 8, 2000, "row hits of the throttled port");
    wait_reads(first + 12, 4, 2000, "misses of another port");

    // writes of both ports in a batch
    cfg.wq_hwm = 2;
    cfg.wq_lwm = 0;
    wr_before = n_wr_cmd;
    for (int i = 0; i < 4; i++) push_write(compose(1, 6, i, 9, i), '1, 0, 2);
    for (int i = 0; i < 4; i++) push_write(compose(1, 7, i, 9, i), '1, 0, 1);
    for (int k = 0; k < 2000 && n_wr_cmd - wr_before < 4; k++) @(posedge clk);
    wait_cycles(200);
    if (reads_done(first + 8, 4) != 0) fail("a miss of the throttled port completed");
    if (n_wr_cmd - wr_before != 4) begin
      fail($sformatf("%0d writes issued beside the throttle, expected the 4 of port 1",
                     n_wr_cmd - wr_before));
    end
    gate.port_act_block <= '0;
    wait_idle();
    cfg.idle_timer = 16'd64;
    cfg.wq_hwm = 24;
    cfg.wq_lwm = 8;
  endtask

  // scrub reads go to DRAM with their own tag, and a write-back is dropped exactly when a write
  // entry holds its line
  task automatic test_scrub();
    logic [LINE_ADDR_W-1:0] held;
    logic [LINE_ADDR_W-1:0] spare;
    logic [LINE_ADDR_W-1:0] later;
    held  = compose(0, 4, 1, 2, 3);
    spare = compose(0, 4, 1, 2, 4);
    later = compose(1, 1, 3, 8, 5);

    // a write held in the queue by the gates of its rank
    gate.rd_block <= 2'b01;
    gate.wr_block <= 2'b01;
    push_write(held, 64'h0000_0000_0000_FFFF);
    while (wq_pending == '0) @(posedge clk);
    scrub_wr_q.push_back(held);
    while (scrub_wr_q.size() != 0) @(posedge clk);
    if (n_scrub_drop != 1) fail("scrub write-back over a queued write was not dropped");
    scrub_wr_q.push_back(spare);
    while (scrub_wr_q.size() != 0) @(posedge clk);
    if (n_scrub_wr != 1) fail("scrub write-back of a free line was not taken");

    // a scrub read of the held line still reads DRAM, and waits behind a host read
    scrub_rd_q.push_back(held);
    push_read(later);
    scrub_rd_q.push_back(later);
    wait_cycles(20);
    gate.rd_block <= 2'b00;
    gate.wr_block <= 2'b00;
    wait_idle();
    if (n_scrub_rd != 2) fail($sformatf("%0d scrub reads issued, expected 2", n_scrub_rd));
    if (n_fwd != 0) fail("a scrub read was forwarded");

    // once the held write has gone, the line can be scrubbed again
    scrub_wr_q.push_back(held);
    wait_idle();
    if (n_scrub_drop != 1 || n_scrub_wr != 2) fail("scrub write-back after the write was dropped");
  endtask

  // Scrub reads and write-backs open their rows while every port's ACT budget is spent, and a
  // miss of port 0 waits for the throttle to end.
  task automatic test_scrub_throttle();
    longint first;
    longint wr_before = n_wr_cmd;
    longint rd_before = n_scrub_rd;
    gate.port_act_block <= '1;
    first = rd_pushed;
    push_read(compose(0, 5, 1, 9, 0), 0, 0);
    scrub_rd_q.push_back(compose(1, 5, 2, 9, 1));
    scrub_wr_q.push_back(compose(1, 6, 3, 9, 2));
    for (int k = 0; k < 3000 && (n_scrub_rd == rd_before || n_wr_cmd == wr_before); k++) begin
      @(posedge clk);
    end
    wait_cycles(50);
    if (n_scrub_rd != rd_before + 1) fail("the scrub read did not issue under the throttle");
    if (n_wr_cmd != wr_before + 1) fail("the scrub write-back did not issue under the throttle");
    if (n_scrub_act_blocked < 2) begin
      fail($sformatf("%0d scrub ACTs with port 0 blocked, expected 2", n_scrub_act_blocked));
    end
    if (reads_done(first, 1) != 0) fail("a miss of throttled port 0 completed");
    gate.port_act_block <= '0;
    wait_reads(first, 1, 2000, "the miss of port 0 after the throttle");
    wait_idle();
  endtask

  // Scrub requests against full queues. The host requests of the tests below all miss on
  // rank 0, and the scrub request goes to a closed bank of rank 1 (bank 42).
  localparam int SCRUB_BANK_BG = 2;
  localparam int SCRUB_BANK_BA = 2;
  localparam int SCRUB_WAIT_LIMIT = 3000;

  // The queue is full once the host has been refused for eight cycles, with every pushed
  // request offered or, for a busy host, with one still offered.
  task automatic wait_host_full(bit writes, bit busy);
    int low;
    low = 0;
    for (int k = 0; k < SCRUB_WAIT_LIMIT && low < 8; k++) begin
      @(posedge clk);
      if (busy ? (writes ? wr_ins_valid && !wr_ins_ready : rd_ins_valid && !rq_ready) :
          (writes ? wr_q.size() : rd_q.size()) == 0 && !(writes ? wr_ins_ready : rq_ready)) begin
        low++;
      end else begin
        low = 0;
      end
    end
    if (low < 8) fail($sformatf("the host never filled the %s queue", writes ? "write" : "read"));
  endtask

  // wait for the scrub command offered from cycle offer, or give up after the limit
  task automatic wait_scrub_cmd(bit writes, longint offer);
    for (int k = 0; k < SCRUB_WAIT_LIMIT; k++) begin
      if ((writes ? scrub_wr_cmd_at : scrub_rd_cmd_at) >= offer) return;
      @(posedge clk);
    end
  endtask

  // Checks of one scrub request offered from cycle offer: the wait for its insert, and its ACT
  // and column command at most act_limit and col_limit cycles after the insert.
  function automatic void check_scrub(bit writes, longint offer, int wait_limit, int act_limit,
                                      int col_limit);
    string  what;
    longint taken;
    longint waited;
    longint col;
    what  = writes ? "scrub write-back" : "scrub read";
    taken = writes ? scrub_wr_taken_at : scrub_rd_taken_at;
    waited = writes ? scrub_wr_wait : scrub_rd_wait;
    col   = writes ? scrub_wr_cmd_at : scrub_rd_cmd_at;
    $display("%s offered at cycle %0d, inserted at %0d, ACT at %0d, %s at %0d", what, offer,
             taken, scrub_act_at, writes ? "WR" : "RD", col);
    if (taken < offer) begin
      fail($sformatf("%s offered at cycle %0d never inserted", what, offer));
      return;
    end
    if (waited > wait_limit) begin
      fail($sformatf("%s waited %0d cycles for its insert, at most %0d allowed", what, waited,
                     wait_limit));
    end
    if (scrub_act_at < taken || scrub_act_at > taken + act_limit) begin
      fail($sformatf("%s ACT not within %0d cycles of its insert", what, act_limit));
    end
    if (col < taken || col > taken + col_limit) begin
      fail($sformatf("%s %s not within %0d cycles of its insert", what, writes ? "WR" : "RD",
                     col_limit));
    end
  endfunction

  // The entry is in stage 1 in the cycle after its insert and in stage 2 in the one after, so
  // its ACT is on the slots three cycles after the insert when nothing else wants the row
  // slot. The broadcast of the ACT sets the row-hit bit two cycles later, and stages 1 and 2
  // take two more. The bound adds tRCD from the ACT's phase, at most ceil((7 + tRCD) / 8)
  // cycles, rather than taking the larger of the two. Each bank with host misses can take the
  // row slot twice (PRE and ACT) and the column slot once ahead of the scrub request.
  function automatic int scrub_act_cycles(int busy_banks);
    return 3 + 2 * busy_banks;
  endfunction

  function automatic int scrub_col_cycles(int busy_banks);
    return scrub_act_cycles(busy_banks) + 4 + (7 + int'(tim.t_rcd) + 7) / 8 + busy_banks;
  endfunction

  // Host reads held by the ACT throttle fill the read queue, and a scrub read is then
  // inserted in the first cycle it is offered and opens its row at once.
  task automatic test_scrub_full_rd();
    longint first;
    longint offer;
    gap_pct = 0;
    gate.port_act_block <= '1;
    first = rd_pushed;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      push_read(compose(0, i % 8, i / 8 % 4, 20 + i, i), 0, i % NUM_PORTS);
    end
    wait_host_full(1'b0, 1'b0);
    offer = cycle + 1;
    scrub_rd_q.push_back(compose(1, SCRUB_BANK_BG, SCRUB_BANK_BA, 40, 5));
    wait_scrub_cmd(1'b0, offer);
    check_scrub(1'b0, offer, 0, scrub_act_cycles(0), scrub_col_cycles(0));
    if (reads_done(first, RQ_DEPTH) != 0) fail("a host read completed through the throttle");
    gate.port_act_block <= '0;
    wait_idle();
  endtask

  // Host writes held by the ACT throttle fill the write queue, and a scrub write-back is then
  // taken in the cycle after it is first offered, when the line compares come back.
  task automatic test_scrub_full_wr();
    longint wr_before;
    longint offer;
    gap_pct = 0;
    gate.port_act_block <= '1;
    wr_before = n_wr_cmd;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      push_write(compose(0, i % 8, i / 8 % 4, 20 + i, i), '1, 0, i % NUM_PORTS);
    end
    wait_host_full(1'b1, 1'b0);
    offer = cycle + 1;
    scrub_wr_q.push_back(compose(1, SCRUB_BANK_BG, SCRUB_BANK_BA, 40, 6));
    wait_scrub_cmd(1'b1, offer);
    check_scrub(1'b1, offer, 1, scrub_act_cycles(0), scrub_col_cycles(0));
    if (n_scrub_drop != 0) fail("the scrub write-back of a line no write holds was dropped");
    if (n_wr_cmd - wr_before > 1) fail("a host write issued through the throttle");
    gate.port_act_block <= '0;
    wait_idle();
  endtask

  // A host that offers a read or a write in every cycle keeps its queue at its limit, with the
  // requests going to new rows of two banks, so that each bank frees at most one entry per
  // tRC. The host then inserts at most two requests in a row before the kept entry is the only
  // free one, and the scrub request goes in behind them (a write-back one cycle later, as in
  // the test above).
  task automatic test_scrub_busy(bit writes);
    localparam int HOST_BANKS = 2;
    longint offer;
    gap_pct = 0;
    for (int i = 0; i < (writes ? 6 : 8) * (writes ? WQ_DEPTH : RQ_DEPTH); i++) begin
      if (writes) push_write(compose(0, 1, i % HOST_BANKS, 30 + i, i % 128), '1, 0, i % NUM_PORTS);
      else push_read(compose(0, 1, i % HOST_BANKS, 30 + i, i % 128), 0, i % NUM_PORTS);
    end
    wait_host_full(writes, 1'b1);
    if (writes ? !wr_ins_valid : !rd_ins_valid) fail("the host stopped offering");
    offer = cycle + 1;
    if (writes) scrub_wr_q.push_back(compose(1, SCRUB_BANK_BG, SCRUB_BANK_BA, 41, 7));
    else scrub_rd_q.push_back(compose(1, SCRUB_BANK_BG, SCRUB_BANK_BA, 41, 8));
    wait_scrub_cmd(writes, offer);
    check_scrub(writes, offer, HOST_BANKS + int'(writes), scrub_act_cycles(HOST_BANKS),
                scrub_col_cycles(HOST_BANKS));
    if ((writes ? wr_q.size() : rd_q.size()) == 0) fail("the host ran out of requests");
    wait_idle();
  endtask

  // The fence rises in the cycle after the only write's WR, so nothing is left to discard.
  task automatic test_fence_issued();
    int pulses;
    no_final_check = 1'b1;
    gap_pct = 0;
    push_write(compose(0, 1, 1, 2, 3));
    do @(posedge clk); while (!(issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA}));
    fence <= 1'b1;
    pulses = 0;
    repeat (20) begin
      @(posedge clk);
      if (wq_discard) pulses++;
    end
    if (pulses != 0) fail($sformatf("%0d discard pulses with no write left unissued", pulses));
    wait_idle();
  endtask

  // A write batch ends after BATCH.max WR commands while reads wait, here reads held by the read
  // gate of their rank.
  task automatic test_batch_len();
    longint wr_before;
    int run;
    int longest;
    cfg.wq_hwm = 4;
    cfg.wq_lwm = 0;
    cfg.max_batch = 4;
    gap_pct = 0;
    gate.rd_block <= 2'b10;
    for (int i = 0; i < 4; i++) push_read(compose(1, i, 0, 3, i));
    for (int i = 0; i < 16; i++) push_write(compose(0, i % 8, i / 8, 5, i));
    wr_before = n_wr_cmd;
    run = 0;
    longest = 0;
    for (int k = 0; k < 3000 && n_wr_cmd - wr_before < 16; k++) begin
      @(posedge clk);
      if (!u_sched.write_mode_r) run = 0;
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA}) run++;
      if (run > longest) longest = run;
    end
    gate.rd_block <= 2'b00;
    wait_idle();
    $display("longest write batch %0d WR (BATCH.max %0d)", longest, cfg.max_batch);
    if (longest > int'(cfg.max_batch) + 2) fail("write batch ran past BATCH.max while reads waited");
    if (n_wr_cmd - wr_before != 16) fail("not every write issued");
  endtask

  // Under the closed policy a column command right after tRCD would put its internal precharge
  // before ACT + tRAS (tRCD 26, tRAS 52, tRTP 12, and for writes CWL + 8 + tWR of 20), so it
  // must go out without auto-precharge. The command checker holds every RDA and WRA to tRAS.
  task automatic test_ap_tras(bit writes);
    cfg.page_policy = PAGE_CLOSED;
    if (writes) begin
      tim.cwl  = 8;
      tim.t_wr = 4;
    end
    for (int i = 0; i < 48; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = compose(i % 2, (i / 2) % 8, (i / 16) % 4, 1 + i % 3, i);
      if (writes) push_write(line);
      else push_read(line);
      if (i % 8 == 7) wait_idle();
    end
    wait_idle();
    $display("column commands with the internal precharge before tRAS %0d, auto-precharge %0d",
             n_ras_early, n_auto_pre);
    if (n_ras_early == 0) fail("no column command came before ACT + tRAS less its precharge delay");
  endtask

  // Single reads (or full writes) to distinct rows of eight banks, some followed a few cycles
  // later by a hit to the same row. The column commands come before ACT + tRAS less their
  // precharge delay, so many go out as RD or WR, and check_close holds each such row to its
  // close and keeps every row with a queued hit open.
  task automatic test_close_left(tmc_page_e policy, bit writes);
    cfg.page_policy = policy;
    cfg.age_cap     = 16'd2000;
    if (writes) begin
      tim.cwl  = 8;
      tim.t_wr = 4;
    end
    for (int b = 0; b < NUM_BANKS; b++) close_by[b] = -1;
    close_watch = 1'b1;
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 8; i++) begin
        int bank;
        int row;
        logic [LINE_ADDR_W-1:0] line;
        bank = (i + 3 * round) % 8;
        row  = 1 + round * 8 + i;
        line = compose(bank % 2, bank / 2 + 2 * (round % 2), round % 4, row, 8 * i);
        if (writes) push_write(line);
        else push_read(line);
        wait_cycles($urandom_range(4));
        if ($urandom_range(99) < 25) begin
          wait_cycles($urandom_range(8));
          line[6:0] = 7'(8 * i + 1);
          if (writes) push_write(line);
          else push_read(line);
        end
      end
      wait_idle();
      wait_cycles(40);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (tb_open[b]) fail($sformatf("bank %0d still open 40 cycles after the traffic", b));
      end
    end
    close_watch = 1'b0;
    $display("rows owed a close %0d (after WR %0d), closed %0d, kept for a hit %0d, latest %0d cycles after the legal point, auto-precharge %0d",
             n_close_owed, n_close_owed_wr, n_close_done, n_close_kept, close_late_max, n_auto_pre);
    if (n_close_owed < 20) fail("too few rows left open by RD or WR to test their close");
    if (writes && n_close_owed_wr < 10) fail("too few rows left open by WR to test their close");
    if (n_close_done < n_close_owed / 2) fail("too few owed rows closed by PREpb");
  endtask

  // The PREab that the issue stage puts in front of a drained REFab, then a PREab request to
  // the same rank right behind it: the two PREab must be three cycles apart.
  task automatic test_maint_repeat();
    int seen;
    seen = 0;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 8; i++) push_read(compose(0, i, round % 4, 3 + round, i));
      wait_idle();
      if (bank_open == '0) fail("no bank open before the drain");
      maint <= '{valid: 1'b1, cmd: CMD_REFAB, rank: 1'b0, ba: '0, mra: '0, mrd: '0, drain: 1'b1,
                 block_act: 1'b0};
      for (int k = 0; k < 200; k++) begin
        @(posedge clk);
        if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_PREAB) break;
      end
      if (!(issue[1].cmd.valid && issue[1].cmd.cmd == CMD_PREAB)) begin
        fail("no PREab in front of the drained REFab");
      end else begin
        seen++;
      end
      maint <= '{valid: 1'b1, cmd: CMD_PREAB, rank: 1'b0, ba: '0, mra: '0, mrd: '0, drain: 1'b1,
                 block_act: 1'b0};
      wait_cycles(1);
      while (maint.valid) @(posedge clk);
      wait_idle();
    end
    if (seen != 4) fail("the drain PREab was not seen in every round");
  endtask

  // Row-hit reads of one bank group stay queued and ready throughout (tCCD_L of two cycles)
  // while writes to the other bank groups arrive. Every run of WR between two reads is one
  // write batch, so it holds at most BATCH.max WR, and while reads are queued a WR issues only
  // while more writes than the low watermark are queued and not yet issued.
  task automatic test_batch_exact(int hwm, int lwm, int max_batch, int writes);
    int run;
    int longest;
    int first_run;
    int queued;
    bit reads_between;
    cfg.wq_hwm = WQ_CNT_W'(hwm);
    cfg.wq_lwm = WQ_CNT_W'(lwm);
    cfg.max_batch = 8'(max_batch);
    cfg.age_cap = 16'hFFFF;
    tim.t_ccd_l = 16;
    gap_pct = 0;
    for (int i = 0; i < 16; i++) push_read(compose(0, 0, 0, 1, i));
    wait_idle();
    for (int i = 0; i < 400; i++) push_read(compose(0, 0, 0, 1, i % 128));
    wait_cycles(20);
    for (int i = 0; i < writes; i++) push_write(compose(i % 2, 1 + i % 7, i % 4, 2, i));
    run = 0;
    longest = 0;
    first_run = -1;
    queued = 0;
    reads_between = 1'b0;
    for (int k = 0; k < 20000 && (rd_q.size() != 0 || reads_queued() != 0); k++) begin
      @(negedge clk);
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_RD, CMD_RDA} &&
          issue[0].tag.kind == RD_HOST) begin
        if (run != 0 && first_run < 0) first_run = run;
        run = 0;
      end
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA}) begin
        // writes queued and not yet issued, this WR included
        queued = 0;
        for (int e = 0; e < WQ_DEPTH; e++) queued += int'(sh_alloc[e] && !sh_wr_issued[e]);
        if (queued <= lwm && reads_queued() != 0) begin
          fail($sformatf("WR with %0d writes queued and not issued, at the low watermark %0d",
                         queued, lwm));
        end
        run++;
        if (run > longest) longest = run;
      end
    end
    wait_idle();
    $display("first write batch %0d WR, longest %0d (BATCH.max %0d, %0d writes, low watermark %0d)",
             first_run, longest, max_batch, writes, lwm);
    if (longest > max_batch) fail("a write batch ran past BATCH.max while reads waited");
    if (first_run < 0) fail("no write batch ran while the reads were queued");
  endtask

  // An aged miss does not close a row that an aged read hit still waits for.
  task automatic test_aged_hit();
    cfg.age_cap = 50;
    cfg.idle_timer = 16'd60000;
    push_read(compose(0, 6, 3, 1, 0));
    wait_idle();
    gate.rd_block <= 2'b01;
    push_read(compose(0, 6, 3, 1, 1));
    push_read(compose(0, 6, 3, 2, 0));
    wait_cycles(300);
    if (!tb_open[27] || tb_row[27] != 1) fail("the row of an aged read hit was closed for an aged miss");
    gate.rd_block <= 2'b00;
    wait_idle();
    cfg.age_cap = 400;
    cfg.idle_timer = 16'd64;
  endtask

  // Open page: an idle bank closes after the idle time even while other commands to its rank,
  // here an MRR every tenth cycle, use the row slot. Closer MRRs would hold the rank for good.
  task automatic test_idle_close();
    cfg.idle_timer = 16'd100;
    push_read(compose(1, 0, 0, 4, 1));
    wait_idle();
    if (!tb_open[32]) fail("the bank did not stay open after its read");
    for (int k = 0; k < 250; k++) begin
      @(posedge clk);
      if (k % 10 == 0 && !maint.valid && !maint_ack) begin
        maint <= '{valid: 1'b1, cmd: CMD_MRR, rank: 1'b1, ba: '0, mra: 8'h2A, mrd: '0, drain: 1'b0,
                   block_act: 1'b0};
      end
    end
    while (maint.valid) @(posedge clk);
    if (tb_open[32]) fail("an idle bank stayed open past its idle time");
    if (n_maint_ack < 15) fail($sformatf("only %0d MRRs issued", n_maint_ack));
    cfg.idle_timer = 16'd64;
  endtask

  // idle page hit: RD in the cycle after the insert
  task automatic test_latency();
    push_read(compose(0, 2, 1, 7, 1));
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      wait_cycles(20);
      push_read(compose(0, 2, 1, 7, 2 + i));
      wait_idle();
    end
    if (n_issue_lat != 8) fail($sformatf("%0d of 8 idle page hits issued in the next cycle", n_issue_lat));
  endtask

  // PHY timeout fence under traffic
  task automatic test_fence();
    bit pulse_seen;
    int pulses;
    no_final_check = 1'b1;
    for (int i = 0; i < 200; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = pick_line(8, 4, 8);
      if ($urandom_range(99) < 50) push_read(line);
      else push_write(line, rand_mask(30));
    end
    wait_cycles(150);
    fence <= 1'b1;
    pulses = 0;
    for (int i = 0; i < 60; i++) begin
      push_read(pick_line(8, 4, 8));
      push_write(pick_line(8, 4, 8));
    end
    fork
      begin
        repeat (3000) begin
          @(posedge clk);
          if (wq_discard) pulses++;
        end
      end
    join_none
    wait_idle();
    wait_cycles(3000);
    if (pulses != 1) fail($sformatf("%0d discard pulses, expected 1", pulses));
    if (n_err_done == 0) fail("no read completed with an error");
  endtask

  // RMW fills with uncorrectable results carry poison into the WR
  task automatic test_rmw();
    ue_pct = 30;
    for (int i = 0; i < 120; i++) begin
      logic [LINE_ADDR_W-1:0] l;
      l = compose(i % 2, i % 8, i % 4, 1 + i % 3, i % 10);
      push_write(l, rand_mask(100));
      if (i % 3 == 0) push_read(l);
    end
    wait_idle();
    if (n_rmw == 0) fail("no RMW read");
  endtask

  // adaptive policy: a read right behind a write to its bank must not auto-precharge early
  task automatic test_recovery();
    cfg.page_policy = PAGE_ADAPTIVE;
    gap_pct = 0;
    for (int i = 0; i < 16; i++) begin
      longint wr_before;
      wr_before = n_wr_cmd;
      push_write(compose(i % 2, i % 8, i % 4, 3, 0));
      push_write(compose(i % 2, i % 8, i % 4, 3, 1));
      while (n_wr_cmd == wr_before) @(posedge clk);
      push_read(compose(i % 2, i % 8, i % 4, 3, 2));
      wait_idle();
    end
    if (n_recovery_rd == 0) fail("no read reached its bank inside the write recovery");

    // outside the recovery the policy still auto-precharges
    push_read(compose(0, 7, 3, 9, 0));
    wait_idle();
    if (n_auto_pre == 0) fail("no auto-precharge issued");
  endtask

  // a read tied to an entry whose fill was uncorrectable reads the poisoned line from DRAM
  task automatic test_ue_tie();
    ue_pct = 100;
    gap_pct = 0;
    for (int i = 0; i < 8; i++) begin
      logic [LINE_ADDR_W-1:0] l;
      l = compose(i % 2, i % 8, 1, 2, i);
      push_write(l, 64'h0000_0000_0000_FF00);
      while (wq_pending == '0) @(posedge clk);
      push_read(l);
      wait_idle();
      if (seq_path[i] != 0) fail($sformatf("read %0d was not served from DRAM", i));
      if (!dram_poison[longint'(l)]) fail($sformatf("line %h was not written poisoned", l));
    end
    if (n_rmw != 8) fail($sformatf("%0d RMW reads for 8 partial writes", n_rmw));
    if (n_fwd != 0) fail("a read was forwarded");
  endtask

  // merges complete a partial entry before its RMW read, so no fill ever comes
  task automatic test_merge_full();
    gap_pct = 0;
    for (int i = 0; i < 8; i++) begin
      logic [LINE_ADDR_W-1:0] l;
      l = compose(i % 2, i % 8, 2, 5, i);
      push_write(l, 64'h0000_0000_FFFF_FFFF);
      while (wq_pending == '0) @(posedge clk);
      push_read(l);
      push_write(l, 64'hFFFF_FFFF_0000_0000);
      wait_idle(2000);
      if (seq_path[i] != 1) fail($sformatf("read %0d was not forwarded", i));
    end
    if (n_rmw != 0) fail($sformatf("%0d RMW reads, so the merge did not come first", n_rmw));
  endtask


  // ---------------------------------------------------------------------------------------
  // batch end rule

  // writes queued and not yet issued, and reads queued and not yet issued
  function automatic int writes_queued();
    return $countones(wq_pending);
  endfunction

  function automatic int reads_queued();
    int n;
    n = 0;
    for (int s = 0; s < ROB_DEPTH; s++) n += int'(slot_busy[s] && !slot_issued[s]);
    return n + rd_q.size() + int'(rd_cur_valid);
  endfunction

  // Batch changes seen at the falling edge, where every signal of the cycle has settled. A
  // write batch that ends above the low watermark, short of BATCH.max and with no read past
  // the age cap has given way, and one that starts below the high watermark with reads queued
  // and no write past the age cap has resumed. Neither the watermarks nor BATCH.max explain
  // such a change.
  int     batch_gave_way;
  int     batch_resumed;
  int     batch_changes;
  int     batch_empty_short;

  task automatic watch_batches(int cycles);
    bit  mode;
    int  wr_in_batch;
    int  len;
    mode = u_sched.write_mode_r;
    wr_in_batch = 0;
    len = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (u_sched.write_mode_r != mode) begin
        batch_changes++;
        if (mode) begin
          // the write batch has just ended
          if (wr_in_batch == 0 && len < STALL_LIMIT_TB) batch_empty_short++;
          if (writes_queued() > int'(cfg.wq_lwm) && wr_in_batch < int'(cfg.max_batch) &&
              !u_sched.rq_aged) begin
            batch_gave_way++;
          end
        end else if (writes_queued() < int'(cfg.wq_hwm) && reads_queued() != 0 &&
                     !u_sched.wq_aged) begin
          batch_resumed++;
        end
        mode = u_sched.write_mode_r;
        wr_in_batch = 0;
        len = 0;
      end
      len++;
      if (mode && issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA}) wr_in_batch++;
    end
  endtask

  // Every written bank stays busy for CWL + 8 + tWR + tRP after its WRA (13 cycles here), and
  // the reads of two banks of rank 1 leave gaps of their own. The write batch must give way
  // once all four write banks are busy and come back when one frees while no read can go.
  task automatic test_batch_busy();
    cfg.page_policy = PAGE_CLOSED;
    cfg.age_cap = 16'd4000;
    gap_pct = 0;
    for (int i = 0; i < 64; i++) push_read(compose(1, i % 2, 0, 20 + i / 2, i));
    for (int i = 0; i < 64; i++) push_write(compose(0, i % 4, 1, 30 + i / 4, i));
    fork
      watch_batches(3000);
      wait_idle();
    join
    $display("batch changes %0d, gave way %0d, resumed %0d, empty short write batches %0d",
             batch_changes, batch_gave_way, batch_resumed, batch_empty_short);
    if (batch_gave_way == 0) fail("no write batch gave way while its banks were busy");
    if (batch_resumed == 0) fail("no write batch resumed below the high watermark");
    if (batch_empty_short != 0) fail("a write batch ended before any WR and before the stall limit");
    if (n_wr_cmd != 64 || n_rd_done != 64) fail("not every request completed");
  endtask

  // Reads to other rows of one bank keep it busy, so a write to that bank is never the only
  // request that can go. Its wait is bounded by the age cap.
  task automatic test_batch_busy_bank();
    logic [LINE_ADDR_W-1:0] w;
    longint start;
    cfg.page_policy = PAGE_CLOSED;
    cfg.age_cap = 16'd300;
    w = compose(0, 5, 1, 90, 7);
    for (int i = 0; i < 8; i++) push_read(compose(0, 5, 1, 40 + i, i));
    wait_cycles(20);
    push_write(w);
    start = cycle;
    for (int i = 0; i < 120; i++) begin
      push_read(compose(0, 5, 1, 50 + i % 16, i));
      while (rd_q.size() > 4) @(posedge clk);
    end
    wait_idle();
    if (!wr_cmd_cycle.exists(longint'(w))) begin
      fail("the write never issued");
    end else begin
      $display("write to the busy bank issued after %0d cycles (age cap %0d)",
               wr_cmd_cycle[longint'(w)] - start, cfg.age_cap);
      if (wr_cmd_cycle[longint'(w)] - start > longint'(cfg.age_cap) + 60) begin
        fail("the write to a bank kept busy by reads waited past its age cap");
      end
    end
  endtask

  // Adaptive pages with reads to row 1 of bank 5 from three ports always queued, and the only
  // write to row 2 of the same bank. A tCCD_L of four cycles keeps at least two reads waiting.
  // The write is never ready soon, because its PRE would close a row that reads still hit, so
  // only its age cap can start its batch and close the row.
  task automatic test_batch_hot_row();
    logic [LINE_ADDR_W-1:0] w;
    longint start;
    int col;
    int fewest;
    cfg.page_policy = PAGE_ADAPTIVE;
    cfg.age_cap = 16'd300;
    tim.t_ccd_l = 32;
    gap_pct = 0;
    col = 0;
    fewest = RQ_DEPTH;
    w = compose(0, 1, 1, 2, 9);
    start = cycle + 40;
    while (cycle < start + 1200) begin
      @(negedge clk);
      if (cycle == start) push_write(w);
      if (cycle > start && !wr_cmd_cycle.exists(longint'(w)) && reads_queued() < fewest) begin
        fewest = reads_queued();
      end
      if (reads_queued() < 6 && rd_q.size() == 0) push_read(compose(0, 1, 1, 1, col++ % 128), 0, col % 3);
    end
    wait_idle();
    if (!wr_cmd_cycle.exists(longint'(w))) begin
      fail("the write behind the hot row never issued");
    end else begin
      $display("write behind the hot row issued after %0d cycles (age cap %0d)",
               wr_cmd_cycle[longint'(w)] - start, cfg.age_cap);
      if (wr_cmd_cycle[longint'(w)] - start > longint'(cfg.age_cap) + 60) begin
        fail("the write behind a hot read row waited past its age cap");
      end
    end
    if (fewest < 2) fail($sformatf("only %0d reads to the hot row queued at times", fewest));
  endtask

  // Port 3 has spent its ACT budget and fills the host's share of the write queue with writes
  // to closed banks, and more of its writes wait at insert. The batch that the high watermark
  // starts can issue nothing, so it gives way after the stall limit, and the reads of port 0
  // complete long before their age cap. Once the budget is back every write issues.
  task automatic test_batch_full_wq();
    longint first;
    longint held;
    longint worst;
    cfg.age_cap = 16'd2000;
    gap_pct = 0;
    gate.port_act_block <= 4'b1000;
    for (int i = 0; i < 40; i++) push_write(compose(0, i % 8, i / 8 % 4, 60 + i / 32, i), '1, 0, 3);
    while (writes_queued() < WQ_DEPTH - 1) @(posedge clk);
    first = rd_pushed;
    for (int i = 0; i < 24; i++) push_read(compose(1, i % 8, i / 8, 70, i), 0, 0);
    held = 0;
    for (int k = 0; k < 600; k++) begin
      @(negedge clk);
      if (wr_ins_valid && !wr_ins_ready) held++;
    end
    if (held < 500) fail($sformatf("host writes held at insert for only %0d cycles", held));
    if (reads_done(first, 24) != 24) fail("reads waited behind a write batch that could issue nothing");
    worst = 0;
    for (int i = 0; i < 24; i++) begin
      if (read_done(first + i) && seq_latency[first + i] > worst) worst = seq_latency[first + i];
    end
    $display("reads beside the throttled writes: worst latency %0d cycles (age cap %0d)", worst,
             cfg.age_cap);
    if (worst >= longint'(cfg.age_cap)) fail("a read waited for its age cap");
    gate.port_act_block <= '0;
    wait_idle(5000);
    if (n_wr_cmd != 40) fail($sformatf("%0d of 40 writes issued", n_wr_cmd));
  endtask

  // Runs of WR as the slots show them: no host RD between them, no gap of STALL_LIMIT_TB
  // cycles and no ACT to the row of a queued read between two of them. A batch can end and
  // another start inside a run only when no read is queued, when a write passes the age cap,
  // or after a batch gave way to a read that then issued its ACT or waited for the stall limit.
  // So a run is held to BATCH.max while a read has been queued since before its first WR and no
  // write has passed the age cap. A write batch that gave way to a forward, or to a read that
  // the previous cycle's WR or PRE had already put out of reach, breaks this.
  int run_checked;
  int run_longest;
  bit runs_done;

  function automatic bit read_row_queued(tmc_phy_cmd_t c);
    for (int k = 0; k < ROB_DEPTH; k++) begin
      tmc_daddr_t a;
      a = decode(slot_line[k]);
      if (slot_busy[k] && !slot_issued[k] && a.rank == c.rank && a.bg == c.bg && a.ba == c.ba &&
          a.row == c.row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit write_aged();
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (sh_alloc[e] && !sh_wr_issued[e] && cycle - sh_ins_cycle[e] >= longint'(cfg.age_cap)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit read_waiting_since(longint start);
    for (int k = 0; k < ROB_DEPTH; k++) begin
      if (slot_busy[k] && !slot_issued[k] && slot_ins_cycle[k] < start) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic watch_runs();
    int     run;
    longint first_wr;
    longint last_wr;
    bit     split;
    bit     aged;
    run = 0;
    first_wr = 0;
    last_wr = -1000;
    split = 1'b0;
    aged = 1'b0;
    while (!runs_done) begin
      @(negedge clk);
      if (write_aged()) aged = 1'b1;
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_RD, CMD_RDA} &&
          issue[0].tag.kind == RD_HOST) begin
        run = 0;
      end
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA}) begin
        if (run == 0 || split || cycle - last_wr >= STALL_LIMIT_TB) begin
          run = 0;
          first_wr = cycle;
          aged = write_aged();
        end
        split = 1'b0;
        last_wr = cycle;
        run++;
        if (run > run_longest) run_longest = run;
        if (read_waiting_since(first_wr) && !aged) begin
          run_checked++;
          if (run > int'(cfg.max_batch)) begin
            fail($sformatf("WR %0d of one run with a read queued throughout, BATCH.max %0d", run,
                           cfg.max_batch));
          end
        end
      end
      if (run != 0 && issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT &&
          read_row_queued(issue[1].cmd)) begin
        split = 1'b1;
      end
    end
  endtask

  // Port 0 streams reads that no write touches, and ports 1 to 3 write lines and read each
  // twice, so most of those reads are forwarded. Writes to two bank groups wait for tCCD_L_WR,
  // and tWTR outlasts the gap between their WRs, so a write batch often has no WR ready while
  // forwards and the reads behind its last WR seem to be. With close set, port 0 also reads
  // another row of the written banks, and no row is opened ahead for the next batch, so a write
  // batch precharges banks that those reads then see as closed.
  task automatic test_batch_runs(bit close);
    cfg.wq_hwm = WQ_CNT_W'(12);
    cfg.wq_lwm = WQ_CNT_W'(2);
    cfg.max_batch = 8'd4;
    cfg.age_cap = 16'd4000;
    tim.t_ccd_l_wr = 48;
    tim.t_wtr_s = 40;
    tim.t_wtr_l = 60;
    if (close) cfg.ahead_next = '0;
    gap_pct = 0;
    runs_done = 1'b0;
    fork
      watch_runs();
    join_none
    for (int i = 0; i < 600; i++) begin
      logic [LINE_ADDR_W-1:0] w;
      push_read(compose(0, i % 8, 0, 1, i / 8 % 128), 0, 0);
      if (close && i % 4 == 0) begin
        push_read(compose(0, 4 + i / 2 % 2, 2 + i / 4 % 2, 90, i % 128), 0, 0);
      end
      if (i % 2 == 0) begin
        w = compose(0, 4 + i / 2 % 2, 2 + i / 4 % 2, 40 + i / 64, i / 2 % 128);
        push_write(w, '1, 0, 1 + i % 3);
        push_read(w, 0, 1 + i % 3);
        push_read(w, 0, 1 + i % 3);
      end
      while (rd_q.size() > 24 || wr_q.size() > 24) @(posedge clk);
    end
    wait_idle();
    runs_done = 1'b1;
    $display("longest run %0d WR, WR checked against BATCH.max %0d, forwards %0d", run_longest,
             run_checked, n_fwd);
    if (run_checked == 0) fail("no WR was checked against BATCH.max");
    if (n_fwd == 0) fail("no read was forwarded");
  endtask

  // most banks of one rank opened ahead at once
  function automatic int ahead_of_rank(int rank);
    int n;
    n = 0;
    for (int b = rank * BANKS_PER_RANK; b < (rank + 1) * BANKS_PER_RANK; b++) n += int'(tb_ahead[b]);
    return n;
  endfunction

  // With a tRCD of ten cycles, reads alone (a read batch throughout) and then writes alone (a
  // write batch throughout) to 32 banks would keep about ten rows opened ahead. The cap of the
  // running batch allows AHEAD.current of them, plus the three that the four-cycle-old count
  // lets through. A cap above four must let at least four rows open ahead. The age cap lies
  // beyond the 1,500 sampled cycles, so no entry is exempt from the caps while they last.
  task automatic test_batch_ahead();
    int worst_rd;
    int worst_wr;
    int cap;
    int least;
    cap = 2;
    void'($value$plusargs("ahead_cap=%d", cap));
    least = cap < 4 ? cap : 4;
    tim.t_rcd = 80;
    tim.t_ras = 80;
    tim.t_rc = 106;
    cfg.page_policy = PAGE_CLOSED;
    cfg.ahead_current = AHEAD_W'(cap);
    cfg.ahead_next = 0;
    cfg.age_cap = 16'd3000;
    gap_pct = 0;
    worst_rd = 0;
    worst_wr = 0;
    for (int i = 0; i < 96; i++) push_read(compose(1, i % 8, i / 8 % 4, 3 + i / 32, i));
    fork
      wait_idle();
      repeat (1500) begin
        @(negedge clk);
        if (ahead_of_rank(1) > worst_rd) worst_rd = ahead_of_rank(1);
      end
    join
    for (int i = 0; i < 96; i++) push_write(compose(0, i % 8, i / 8 % 4, 3 + i / 32, i));
    fork
      wait_idle();
      repeat (1500) begin
        @(negedge clk);
        if (ahead_of_rank(0) > worst_wr) worst_wr = ahead_of_rank(0);
      end
    join
    $display("rows opened ahead: reads at most %0d, writes at most %0d (AHEAD.current %0d)",
             worst_rd, worst_wr, cfg.ahead_current);
    if (worst_rd > int'(cfg.ahead_current) + 3) fail("reads opened rows ahead past their cap");
    if (worst_wr > int'(cfg.ahead_current) + 3) fail("writes opened rows ahead past their cap");
    if (worst_rd < least || worst_wr < least) begin
      fail($sformatf("fewer than %0d rows were ever opened ahead", least));
    end
  endtask


  // Random traffic for the second candidates. Each run must have met the case it was written
  // for at least once, and every command meets the checker and the model throughout.
  task automatic second_traffic(int ops, int banks, int rows, int cols, int rd_pct);
    gap_pct = 0;
    for (int i = 0; i < ops; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      line = pick_line(banks, rows, cols);
      if ($urandom_range(99) < rd_pct) push_read(line, $urandom_range(3), $urandom_range(3));
      else push_write(line, '1, $urandom_range(3), $urandom_range(3));
      if (rd_q.size() > 48 || wr_q.size() > 48) wait_cycles($urandom_range(10));
    end
    wait_idle(max_cycles);
  endtask

  // The first column candidate fails stage 3 and the second issues, and (finding 29) the
  // second one's bank is that of a row candidate beside it, with no command pair to one bank.
  task automatic test_second_col();
    int banks;
    int rows;
    banks = 64;
    rows = 8;
    void'($value$plusargs("banks=%d", banks));
    void'($value$plusargs("rows=%d", rows));
    second_traffic(3000, banks, rows, 16, 70);
    if (n_col_second == 0) fail("no second column candidate issued after its first failed");
    if ($test$plusargs("row_bank") && n_col_second_row == 0) begin
      fail("no second column candidate issued beside a row candidate to its bank");
    end
  endtask

  // The first row candidate fails stage 3 for the reason named by +why and the second issues in
  // the same cycle. The reason comes from the model's own state.
  task automatic test_second_row();
    string why;
    int banks;
    int rows;
    if (!$value$plusargs("why=%s", why)) why = "tRRD_L";
    banks = 64;
    rows = 16;
    void'($value$plusargs("banks=%d", banks));
    void'($value$plusargs("rows=%d", rows));
    second_traffic(3000, banks, rows, 4, 70);
    if (!n_row_why.exists(why)) begin
      fail($sformatf("the first row candidate was never passed over for %s", why));
    end
  endtask

  // Finding 30: reads to closed banks of one rank open a row in nearly every cycle, so ACTs go
  // out in three consecutive cycles and tFAW places the last of them inside its cycle. The
  // engine's masks lack the previous cycle's ACT, which the model checks.
  task automatic test_faw_run();
    gap_pct = 0;
    cfg.page_policy = PAGE_CLOSED;
    for (int i = 0; i < 600; i++) push_read(compose(0, i % 8, i / 8 % 4, 10 + i / 32, i % 16));
    wait_idle();
    if (n_faw_run == 0) fail("no ACT in the third of three consecutive cycles was placed by tFAW");
  endtask

  // Finding 33: reads keep hitting the open row of bank 9 (bank group 2), three in four of them
  // to bank 9 itself and the rest to bank 10, so tRTP never runs out between them. A read to another row of bank 9 passes its
  // age cap, its PRE is picked, no new column command to the old row is picked, and the read
  // completes within its age cap and the time to close and open the row.
  task automatic test_aged_stream();
    logic [LINE_ADDR_W-1:0] miss;
    longint first;
    longint start;
    int col;
    cfg.age_cap = 16'd200;
    cfg.idle_timer = 16'd60000;
    tim.t_rtp = 24;
    gap_pct = 0;
    col = 0;
    miss = compose(0, 2, 1, 7, 5);
    start = cycle + 30;
    first = -1;
    while (cycle < start + 800) begin
      @(negedge clk);
      if (cycle == start) begin
        first = rd_pushed;
        push_read(miss);
      end
      if (reads_queued() < 8 && rd_q.size() == 0) begin
        push_read(compose(0, 2, col % 4 == 3 ? 2 : 1, 3, col % 128), 0, col % 3);
        col++;
      end
    end
    wait_idle();
    if (first < 0 || !read_done(first)) begin
      fail("the aged miss behind the hit stream never completed");
    end else begin
      $display("aged miss behind a hit stream completed after %0d cycles (age cap %0d)",
               seq_latency[first], cfg.age_cap);
      if (seq_latency[first] > longint'(cfg.age_cap) + 60) begin
        fail("the miss behind a hit stream waited past its age cap");
      end
    end
  endtask


  // Finding 32: hits to open rows in four bank groups with tCCD_L of two cycles. The read gate
  // holds the reads until the queue is full, so that stage 2 has a choice. It keeps the next
  // column pick out of the bank groups of both column candidates in stage 3, so the first
  // candidate never meets tCCD_L from the previous cycle and never needs its second.
  task automatic test_col_avoid();
    gap_pct = 0;
    cfg.age_cap = 16'd4000;
    cfg.idle_timer = 16'd60000;
    for (int g = 0; g < 4; g++) push_read(compose(0, g, 0, 5, 0));
    wait_idle();
    gate.rd_block <= 2'b01;
    for (int i = 0; i < 400; i++) push_read(compose(0, i % 4, 0, 5, 1 + i / 4 % 120));
    wait_cycles(100);
    gate.rd_block <= 2'b00;
    wait_idle();
    if (n_col_second != 0) begin
      fail($sformatf("the first column candidate failed %0d times in a hit stream over four bank groups",
                     n_col_second));
    end
  endtask

  // Row commands the same way: misses to closed banks of eight bank groups with tRRD_L of two
  // cycles, held by the ACT gate until the queue is full. The row pick keeps out of the bank groups of both row candidates in stage 3, so the
  // first row candidate is never held by tRRD_L.
  task automatic test_row_avoid();
    gap_pct = 0;
    cfg.age_cap = 16'd4000;
    cfg.page_policy = PAGE_CLOSED;
    gate.act_block <= 2'b01;
    for (int i = 0; i < 512; i++) push_read(compose(0, i % 8, i / 8 % 4, 20 + i / 32, 0));
    wait_cycles(100);
    gate.act_block <= 2'b00;
    wait_idle();
    if (n_row_why.exists("tRRD_L")) begin
      fail($sformatf("the first row candidate was held by tRRD_L %0d times", n_row_why["tRRD_L"]));
    end
  endtask

  // Column picks against the bank groups of the stage 3 column candidates. The model takes the
  // entries that the testbench knows to be column-ready and applies the rule of stage 2: the
  // oldest outside the bank groups of the candidates of the same rank, or the oldest of all when
  // every one is inside. An entry in stage 3 goes back through stage 1, so we leave out the
  // candidates of the cycle of the pick and of the cycle before. Timing is not modelled here,
  // which is safe only where every hit stays ready soon, as at the default timing set.
  int     pick_order[longint];
  int     pick_pushed;
  bit     pick_watch_stop;
  longint n_pick_checked;
  longint n_pick_steered;
  longint n_pick_other_rank;

  function automatic bit col_avoided(tmc_sched_pkg::tmc_col_cand_t [1:0] stage3, tmc_daddr_t a);
    for (int k = 0; k < 2; k++) begin
      if (stage3[k].valid && stage3[k].kind != tmc_sched_pkg::COL_FWD &&
          stage3[k].addr.rank == a.rank && stage3[k].addr.bg == a.bg) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_stage3(tmc_sched_pkg::tmc_col_cand_t [1:0] stage3, bit wq, int id);
    for (int k = 0; k < 2; k++) begin
      if (stage3[k].valid && stage3[k].wq == wq &&
          (wq ? int'(stage3[k].idx) : int'(stage3[k].slot)) == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_col_pick(bit wq, tmc_sched_pkg::tmc_col_cand_t pick,
                                         tmc_sched_pkg::tmc_col_cand_t [1:0] prior,
                                         tmc_sched_pkg::tmc_col_cand_t [1:0] older);
    logic [LINE_ADDR_W-1:0] picked;
    logic [LINE_ADDR_W-1:0] line;
    tmc_daddr_t a;
    int oldest;
    bit oldest_avoided;
    int oldest_free;
    int entries;
    entries = wq ? WQ_DEPTH : ROB_DEPTH;
    picked = wq ? sh_line[pick.idx[WQ_IDX_W-1:0]] : slot_line[pick.slot];
    if (!pick_order.exists(longint'(picked))) begin
      fail($sformatf("column pick of line %h, which this test did not queue", picked));
      return;
    end

    // column-ready entries in the pick's cycle
    oldest = -1;
    oldest_avoided = 1'b0;
    oldest_free = -1;
    for (int id = 0; id < entries; id++) begin
      int o;
      if (wq ? !sh_alloc[id] || sh_wr_issued[id] : !slot_busy[id] || slot_issued[id]) continue;
      if (in_stage3(prior, wq, id) || in_stage3(older, wq, id)) continue;
      line = wq ? sh_line[id] : slot_line[id];
      a = decode(line);
      if (!pick_order.exists(longint'(line)) || !tb_open[bank_index(a)] ||
          tb_row[bank_index(a)] != a.row) begin
        continue;
      end
      o = pick_order[longint'(line)];
      if (oldest < 0 || o < oldest) begin
        oldest = o;
        oldest_avoided = col_avoided(prior, a);
      end
      if (!col_avoided(prior, a) && (oldest_free < 0 || o < oldest_free)) oldest_free = o;
    end

    n_pick_checked++;
    if (oldest_avoided && oldest_free >= 0) n_pick_steered++;
    a = decode(picked);
    if (!col_avoided(prior, a) && prior[0].valid && a.bg == prior[0].addr.bg) n_pick_other_rank++;
    if (col_avoided(prior, a) && oldest_free >= 0) begin
      fail($sformatf("cycle %0d: column pick in rank %0d bank group %0d of a stage 3 candidate, while an entry outside was ready",
                     cycle, a.rank, a.bg));
    end else if (!col_avoided(prior, a) && oldest_free >= 0 &&
                 oldest_free < pick_order[longint'(picked)]) begin
      fail($sformatf("cycle %0d: column pick in rank %0d bank group %0d passed over an older ready entry",
                     cycle, a.rank, a.bg));
    end
  endfunction

  task automatic watch_col_picks(bit wq);
    tmc_sched_pkg::tmc_col_cand_t [1:0] now;
    tmc_sched_pkg::tmc_col_cand_t [1:0] prior;
    tmc_sched_pkg::tmc_col_cand_t [1:0] older;
    prior = '0;
    older = '0;
    while (!pick_watch_stop) begin
      @(negedge clk);
      now = u_sched.u_issue.col_r;
      if (now[0].valid && now[0].wq == wq && (prior[0].valid || prior[1].valid)) begin
        check_col_pick(wq, now[0], prior, older);
      end
      older = prior;
      prior = now;
    end
  endtask

  // Six hits to each bank (row 5, bank 0) of bank group 0 and then of bank group 2 of rank 0,
  // with bank group 0 of rank 1 between them in the two-rank run. They wait behind the gate
  // until all are queued and are then let go at once. Both bank groups are in the even half, so
  // stage 3 never holds a second column candidate and the first one alone sets what is avoided.
  task automatic col_pick_run(bit wq, bit two_ranks, int first_col);
    int ranks[3];
    int groups[3];
    int banks;
    longint checked;
    longint steered;
    longint other_rank;
    string  what;
    checked    = n_pick_checked;
    steered    = n_pick_steered;
    other_rank = n_pick_other_rank;
    ranks  = '{0, 1, 0};
    groups = '{0, 0, 2};
    banks  = 3;
    if (!two_ranks) begin
      ranks[1]  = 0;
      groups[1] = 2;
      banks     = 2;
    end

    gate.rd_block <= '1;
    gate.wr_block <= '1;
    for (int b = 0; b < banks; b++) begin
      for (int i = 0; i < 6; i++) begin
        logic [LINE_ADDR_W-1:0] line;
        line = compose(ranks[b], groups[b], 0, 5, first_col + i);
        pick_order[longint'(line)] = pick_pushed;
        pick_pushed++;
        if (wq) push_write(line);
        else push_read(line);
      end
    end
    while (rd_q.size() != 0 || rd_cur_valid || wr_q.size() != 0 || wr_cur_valid) @(posedge clk);
    wait_cycles(4);

    pick_watch_stop = 1'b0;
    fork
      watch_col_picks(wq);
      begin
        gate.rd_block <= '0;
        gate.wr_block <= '0;
        wait_idle();
        pick_watch_stop = 1'b1;
      end
    join

    checked    = n_pick_checked - checked;
    steered    = n_pick_steered - steered;
    other_rank = n_pick_other_rank - other_rank;
    what = wq ? "writes" : "reads";
    what = {what, two_ranks ? " in two ranks" : " in one rank"};
    $display("%s: %0d column picks checked, %0d moved out of a candidate's bank group, %0d to its bank group in the other rank",
             what, checked, steered, other_rank);
    if (steered == 0) fail("no column pick had to leave the bank group of a stage 3 candidate");
    if (two_ranks && other_rank == 0) begin
      fail("no column pick went to a stage 3 candidate's bank group in the other rank");
    end
  endtask

  // the read queue, then a write batch, each in one rank and in two
  task automatic test_col_avoid_first();
    gap_pct = 0;
    cfg.age_cap = 16'd4000;
    cfg.idle_timer = 16'd60000;
    for (int r = 0; r < 2; r++) begin
      for (int g = 0; g < 4; g += 2) push_read(compose(r, g, 0, 5, 0));
    end
    wait_idle();

    col_pick_run(1'b0, 1'b0, 1);
    col_pick_run(1'b0, 1'b1, 10);
    col_pick_run(1'b1, 1'b0, 20);
    col_pick_run(1'b1, 1'b1, 30);
  endtask


  // Writes to closed banks while the model's masks have random holes, so that many a row
  // candidate fails stage 3. Only a PRE refused for waiting hits may mark an entry blocked, so
  // every write issues long before its age cap.
  task automatic test_wr_unblocked();
    longint start;
    longint worst;
    gap_pct = 0;
    cfg.age_cap = 16'd3000;
    start = cycle;
    for (int i = 0; i < 96; i++) push_write(compose(i % 2, i % 8, i / 8 % 4, 40 + i / 32, i % 16));
    wait_idle();
    worst = 0;
    foreach (wr_cmd_cycle[line]) begin
      if (wr_cmd_cycle[line] - start > worst) worst = wr_cmd_cycle[line] - start;
    end
    $display("last of 96 writes issued %0d cycles after the first insert (age cap %0d)", worst,
             cfg.age_cap);
    if (worst >= longint'(cfg.age_cap)) fail("a write waited for its age cap");
  endtask

  // Finding 33 with a second row candidate in most cycles: beside the hit stream to bank 9,
  // misses to new rows of four banks in the odd bank groups of rank 1 need a PRE and an ACT
  // each, which keeps the other half's row candidate busy. When the
  // aged entry's PRE fails and the second candidate issues, the close of the old row must still
  // start, so the miss completes within its age cap.
  task automatic test_aged_stream_busy();
    logic [LINE_ADDR_W-1:0] miss;
    longint first;
    longint start;
    int col;
    int other;
    cfg.age_cap = 16'd200;
    cfg.idle_timer = 16'd60000;
    tim.t_rtp = 24;
    gap_pct = 0;
    col = 0;
    other = 0;
    miss = compose(0, 2, 1, 7, 5);
    start = cycle + 30;
    first = -1;
    while (cycle < start + 800) begin
      @(negedge clk);
      if (cycle == start) begin
        first = rd_pushed;
        push_read(miss);
      end
      if (reads_queued() < 16 && rd_q.size() == 0) begin
        if (col % 2 == 0) begin
          push_read(compose(0, 2, col % 8 == 6 ? 2 : 1, 3, col % 128), 0, col % 3);
        end else begin
          push_read(compose(1, 1 + 2 * (other % 4), 0, 50 + other % 61, 0), 0, 3);
          other++;
        end
        col++;
      end
    end
    wait_idle();
    if (first < 0 || !read_done(first)) begin
      fail("the aged miss behind the hit stream never completed");
    end else begin
      $display("aged miss behind a hit stream completed after %0d cycles (age cap %0d)",
               seq_latency[first], cfg.age_cap);
      if (seq_latency[first] > longint'(cfg.age_cap) + 60) begin
        fail("the miss behind a hit stream waited past its age cap");
      end
    end
  endtask

  // A write batch opens a row for a write, and a read to another row of that bank passes the
  // age cap before the write's WR can follow the ACT. The read batch that this starts does not
  // give way while the read is aged, so the read has to close the claimed row itself rather
  // than wait for the write to pass the age cap too.
  task automatic test_aged_claimed();
    logic [LINE_ADDR_W-1:0] miss;
    logic [LINE_ADDR_W-1:0] opener;
    tmc_daddr_t target;
    int bank;
    longint seq;
    longint inserted;
    longint act_cycle;
    longint wr_cycle;
    longint bound;
    cfg.age_cap = 16'd300;
    cfg.idle_timer = 16'd60000;
    cfg.wq_lwm = '0;
    cfg.max_batch = 8'd255;
    cfg.ahead_next = '0;
    tim.t_rcd = 160;
    tim.t_ras = 160;
    tim.t_rc = 186;
    gap_pct = 0;
    miss = compose(0, 2, 1, 9, 4);
    opener = compose(0, 2, 1, 7, 4);
    target = decode(miss);
    bank = int'({target.rank, target.bg, target.ba});
    act_cycle = -1;
    wr_cycle = -1;

    // Row hits in two banks of one bank group keep a write batch running, with a write ready
    // soon in every cycle, and tCCD_L_WR keeps the batch below BATCH.max.
    seq = -1;
    inserted = cycle + 60;
    for (int i = 0; cycle < inserted + longint'(cfg.age_cap) + 400; i++) begin
      @(negedge clk);
      if (cycle == inserted) begin
        seq = rd_pushed;
        push_read(miss);
      end
      if (cycle == inserted + longint'(cfg.age_cap) - 12) push_write(opener);
      if (cycle < inserted + longint'(cfg.age_cap) && writes_queued() < 8 && wr_q.size() == 0)
        push_write(compose(1, 0, i % 2, 3, i / 2 % 128));
      if (issue[1].cmd.valid && issue[1].cmd.cmd == CMD_ACT && cmd_bank(issue[1].cmd) == bank &&
          act_cycle < 0)
        act_cycle = cycle;
      if (issue[0].cmd.valid && issue[0].cmd.cmd inside {CMD_WR, CMD_WRA} &&
          cmd_bank(issue[0].cmd) == bank && wr_cycle < 0)
        wr_cycle = cycle;
    end
    wait_idle();

    // close, tRP and tRCD, plus one wait for the aged close and the read's own pipeline
    bound = longint'(cfg.age_cap) + longint'(cfg.age_cap) / 16 +
        (int'(tim.t_rp) + int'(tim.t_rcd) + int'(tim.cl)) / 8 + 40;
    $display("read inserted at cycle %0d, ACT for the write at %0d, its WR at %0d, read latency %0d (bound %0d)",
             inserted, act_cycle, wr_cycle, read_done(seq) ? seq_latency[seq] : -1, bound);
    if (act_cycle < 0 || act_cycle >= inserted + longint'(cfg.age_cap))
      fail("the write's row was not opened before the read passed the age cap");
    if (!read_done(seq)) fail("the aged read never completed");
    else if (seq_latency[seq] > bound)
      fail($sformatf("the aged read waited %0d cycles behind a claimed row, bound %0d",
                     seq_latency[seq], bound));
  endtask

  // An aged miss to bank 9 behind a hit stream to its open row, with misses to new rows in the
  // odd bank groups of rank 1 beside it, so that the second row candidate issues in most cycles
  // in which the aged PRE fails. Once the pick pipeline has seen the aged miss, no column command
  // may go to the old row, and the PRE must follow as soon as our timing model allows it.
  task automatic test_aged_close();
    logic [LINE_ADDR_W-1:0] miss;
    tmc_daddr_t target;
    int bank;
    int slot;
    int col;
    int other;
    longint start;
    longint aged_at;
    longint pre_cycle;
    longint last_col;
    longint legal_at;
    int late_cols;
    cfg.age_cap = 16'd200;
    cfg.idle_timer = 16'd60000;
    tim.t_rtp = 24;
    gap_pct = 0;
    col = 0;
    other = 0;
    miss = compose(0, 2, 1, 7, 5);
    target = decode(miss);
    bank = int'({target.rank, target.bg, target.ba});
    start = cycle + 30;
    slot = -1;
    aged_at = -1;
    pre_cycle = -1;
    last_col = -1;
    legal_at = -1;
    late_cols = 0;
    while (cycle < start + 800) begin
      @(negedge clk);
      if (cycle == start) push_read(miss);
      if (slot < 0) begin
        for (int i = 0; i < ROB_DEPTH; i++) begin
          if (slot_busy[i] && !slot_issued[i] && slot_line[i] == miss) slot = i;
        end
        if (slot >= 0) aged_at = slot_ins_cycle[slot] + longint'(cfg.age_cap);
      end

      // column commands to the old row and the close of bank 9
      if (pre_cycle < 0 && slot >= 0 && issue[0].cmd.valid && cmd_bank(issue[0].cmd) == bank) begin
        last_col = cycle;
        if (aged_at >= 0 && cycle > aged_at + AGED_CLOSE_CYCLES) begin
          late_cols++;
          $display("cycle %0d: %s to the old row of bank %0d, %0d cycles past the age cap",
                   cycle, issue[0].cmd.cmd.name(), bank, cycle - aged_at);
        end
      end
      if (aged_at >= 0 && pre_cycle < 0 && legal_at < 0 && cycle > aged_at + AGED_CLOSE_CYCLES &&
          model_legal(u_model.pre_at[bank]) != '0) begin
        legal_at = cycle;
      end
      if (pre_cycle < 0 && slot >= 0 && issue[1].cmd.valid && issue[1].cmd.cmd == CMD_PREPB &&
          cmd_bank(issue[1].cmd) == bank) begin
        pre_cycle = cycle;
      end

      if (reads_queued() < 16 && rd_q.size() == 0) begin
        if (col % 2 == 0) begin
          push_read(compose(0, 2, col % 8 == 6 ? 2 : 1, 3, col % 128), 0, col % 3);
        end else begin
          push_read(compose(1, 1 + 2 * (other % 4), other / 4 % 4, 50 + other % 61, 0), 0, 3);
          other++;
        end
        col++;
      end
    end
    wait_idle();
    $display("miss aged at cycle %0d, last column command to the old row at %0d, PRE legal at %0d, PRE at %0d",
             aged_at, last_col, legal_at, pre_cycle);
    if (aged_at < 0 || pre_cycle < 0) begin
      fail("the aged miss was never inserted or its bank never closed");
    end else if (pre_cycle < aged_at) begin
      fail("the old row closed before the miss passed its age cap");
    end else begin
      if (late_cols != 0) begin
        fail($sformatf("%0d column commands to the old row after the close of the aged miss",
                       late_cols));
      end
      if (pre_cycle > aged_at + AGED_CLOSE_CYCLES &&
          (legal_at < 0 || pre_cycle > legal_at + AGED_PRE_SLACK)) begin
        fail("the aged miss's PRE came later than the timing model allows");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin
    int ops;
    int policy;
    int knob;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    use_model = $test$plusargs("mask_model");
    trace = $value$plusargs("trace_from=%d", trace_from);
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = trace_from + 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES_DEFAULT;
    if (!$value$plusargs("rd_lat=%d", rd_lat)) rd_lat = 8;
    if (!$value$plusargs("credit_delay=%d", credit_delay)) credit_delay = 6;
    if (!$value$plusargs("err_ready_pct=%d", err_ready_pct)) err_ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("maint_pct=%d", maint_pct)) maint_pct = 0;
    if (!$value$plusargs("block_pct=%d", block_pct)) block_pct = 0;
    if (!$value$plusargs("gate_pct=%d", gate_pct)) gate_pct = 0;
    if (!$value$plusargs("scrub_pct=%d", scrub_pct)) scrub_pct = 0;
    if (!$value$plusargs("jitter=%d", jitter_pct)) jitter_pct = 0;
    if (!$value$plusargs("ue_pct=%d", ue_pct)) ue_pct = 0;
    if (!$value$plusargs("ops=%d", ops)) ops = 2000;
    no_final_check = 1'b0;
    n_recovery_rd = 0;
    scrub_rd_since = -1;
    scrub_wr_since = -1;
    scrub_rd_taken_at = -1;
    scrub_wr_taken_at = -1;
    scrub_act_at = -1;
    scrub_rd_cmd_at = -1;
    scrub_wr_cmd_at = -1;
    host_rd_over = 1'b0;
    host_wr_over = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) tb_wr_ck[b] = -100000;
    for (int b = 0; b < NUM_BANKS; b++) tb_act_ck[b] = -100000;

    cfg = '0;
    cfg.two_ranks   = 1'b1;
    cfg.banks32     = 1'b1;
    cfg.ecc_en      = 1'b1;
    cfg.wq_hwm      = 24;
    cfg.wq_lwm      = 8;
    cfg.max_batch   = 16;
    cfg.ahead_current = 8;
    cfg.ahead_next  = 6;
    cfg.age_cap     = 400;
    cfg.idle_timer  = 64;
    cfg.page_policy = PAGE_OPEN;
    cfg.phy_rd_lat  = 4;
    cfg.phy_wr_off  = 4;
    cfg.rd_window   = 16;
    if ($value$plusargs("hwm=%d", knob)) cfg.wq_hwm = WQ_CNT_W'(knob);
    if ($value$plusargs("lwm=%d", knob)) cfg.wq_lwm = WQ_CNT_W'(knob);
    if ($value$plusargs("max_batch=%d", knob)) cfg.max_batch = 8'(knob);
    if ($value$plusargs("age_cap=%d", knob)) cfg.age_cap = 16'(knob);
    if ($value$plusargs("ahead_current=%d", knob)) cfg.ahead_current = AHEAD_W'(knob);
    if ($value$plusargs("ahead_next=%d", knob)) cfg.ahead_next = AHEAD_W'(knob);
    if ($value$plusargs("idle_timer=%d", knob)) cfg.idle_timer = 16'(knob);
    if ($value$plusargs("policy=%d", policy)) cfg.page_policy = tmc_page_e'(policy);
    model_check = !$test$plusargs("no_model_check");

    // DDR5-3200-like timing set in CK, with short refresh times
    tim = '0;
    tim.t_rcd = 26;
    tim.t_rp = 26;
    tim.t_ras = 52;
    tim.t_rc = 78;
    tim.t_rrd_s = 8;
    tim.t_rrd_l = 8;
    tim.t_faw = 32;
    tim.t_ccd_s = 8;
    tim.t_ccd_l = 8;
    tim.t_ccd_l_wr = 16;
    tim.t_wtr_s = 4;
    tim.t_wtr_l = 16;
    tim.t_rtp = 12;
    tim.t_wr = 48;
    tim.cl = 26;
    tim.cwl = 24;
    tim.t_rtrs = 2;
    tim.t_rtw = 14;
    tim.t_rfc = 160;
    tim.t_rfcsb = 96;
    tim.t_refsbrd = 24;
    tim.t_rfm = 96;
    tim.t_mrw = 8;
    tim.t_mrd = 16;
    tim.t_mrr = 16;
    tim.t_xp = 12;
    tim.t_xs = 200;
    tim.t_cpded = 8;
    tim.t_refi = 16'd6240;
    tim.t_abo = 288;
    tim.t_alert_quiet = 8;
    if ($value$plusargs("t_rrd_s=%d", knob)) tim.t_rrd_s = TIM_W'(knob);
    if ($value$plusargs("t_rrd_l=%d", knob)) tim.t_rrd_l = TIM_W'(knob);
    if ($value$plusargs("t_faw=%d", knob)) tim.t_faw = TIM_W'(knob);
    if ($value$plusargs("t_ccd_l=%d", knob)) tim.t_ccd_l = TIM_W'(knob);
    if ($value$plusargs("t_rtp=%d", knob)) tim.t_rtp = TIM_W'(knob);

    fence         = 1'b0;
    err_ready     = 1'b0;
    gate          = '0;
    scrub_rd      = '0;
    scrub_wr      = '0;
    scrub_wr_data = '0;
    scrub_rd_valid = 1'b0;
    scrub_wr_valid = 1'b0;
    rd_ins        = '0;
    wr_ins        = '0;
    wr_ins_data   = '0;
    wr_ins_mask   = '0;
    fill_idx      = '0;
    fill_ue       = 1'b0;
    fill_data     = '0;
    rst_n         = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "basic":       test_basic();
      "random":      test_random(ops);
      "rd_soon_exact": test_rd_soon_exact(ops);
      "f1_tie":      test_f1_tie();
      "f3_credit":   test_f3_credit();
      "f4_aged":     test_f4_aged_read();
      "f5_merge":    test_f5_merge();
      "f6_closed":   test_f6_page(PAGE_CLOSED);
      "f6_adaptive": test_f6_page(PAGE_ADAPTIVE);
      "c5_stream":   test_c5_stream();
      "maint":       test_maint();
      "ins_race":    test_ins_race();
      "latency":     test_latency();
      "fence":       test_fence();
      "rmw":         test_rmw();
      "recovery":    test_recovery();
      "ue_tie":      test_ue_tie();
      "merge_full":  test_merge_full();
      "reset":       test_reset();
      "gate":        test_gate();
      "maint_hold":  test_maint_hold();
      "gate_next":   test_gate_next();
      "port_throttle": test_port_throttle();
      "scrub":       test_scrub();
      "scrub_throttle": test_scrub_throttle();
      "scrub_full_rd": test_scrub_full_rd();
      "scrub_full_wr": test_scrub_full_wr();
      "scrub_busy_rd": test_scrub_busy(1'b0);
      "scrub_busy_wr": test_scrub_busy(1'b1);
      "fence_issued": test_fence_issued();
      "batch_len":   test_batch_len();
      "ap_tras_rd":  test_ap_tras(1'b0);
      "ap_tras_wr":  test_ap_tras(1'b1);
      "close_left_rd": test_close_left(PAGE_CLOSED, 1'b0);
      "close_left_wr": test_close_left(PAGE_CLOSED, 1'b1);
      "close_left_adaptive": test_close_left(PAGE_ADAPTIVE, 1'b0);
      "maint_repeat": test_maint_repeat();
      "batch_max_exact": test_batch_exact(10, 2, 3, 28);
      "batch_runs":  test_batch_runs(1'b0);
      "batch_runs_close": test_batch_runs(1'b1);
      "batch_lwm_exact": test_batch_exact(12, 4, 64, 14);
      "aged_hit":    test_aged_hit();
      "idle_close":  test_idle_close();
      "batch_busy":  test_batch_busy();
      "batch_busy_bank": test_batch_busy_bank();
      "batch_hot_row": test_batch_hot_row();
      "batch_full_wq": test_batch_full_wq();
      "batch_ahead": test_batch_ahead();
      "second_col":  test_second_col();
      "second_row":  test_second_row();
      "faw_run":     test_faw_run();
      "aged_stream": test_aged_stream();
      "col_avoid":   test_col_avoid();
      "row_avoid":   test_row_avoid();
      "col_avoid_first": test_col_avoid_first();
      "wr_unblocked": test_wr_unblocked();
      "aged_stream_busy": test_aged_stream_busy();
      "aged_close":  test_aged_close();
      "aged_claimed": test_aged_claimed();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1);
      end
    endcase

    if (!no_final_check) final_check();
    report_second();
    $display("cycles %0d: reads %0d (fwd %0d), writes %0d (WR %0d, merges %0d), RMW %0d, ACT %0d, PRE %0d, auto-pre %0d, maint %0d, errors %0d, scrub reads %0d writes %0d drops %0d",
             cycle, n_rd_done, n_fwd, n_wr_acc, n_wr_cmd, n_wr_merge, n_rmw, n_act, n_pre,
             n_auto_pre, n_maint_ack, n_err_done, n_scrub_rd, n_scrub_wr, n_scrub_drop);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
