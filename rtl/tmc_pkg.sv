// Types, widths and enums shared between the Thielsen-DMC units
package tmc_pkg;

  // host side
  localparam int NUM_PORTS = 4;
  localparam int PORT_W = 2;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ADDR_W = 40;
  localparam int QOS_W = 2;
  localparam int NUM_QOS = 4;

  // lines
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = 8 * LINE_BYTES;
  localparam int MASK_W = LINE_BYTES;
  localparam int LINE_ADDR_W = AXI_ADDR_W - 6;
  localparam int LSEL_W = 6;
  localparam int MAX_BURST_LINES = 64;
  localparam int BLINES_W = 7;

  // channel geometry
  localparam int NUM_SC = 2;
  localparam int MAX_RANKS = 2;
  localparam int RANK_W = 1;
  localparam int BG_W = 3;
  localparam int BA_W = 2;
  localparam int ROW_W = 18;
  localparam int COL_W = 11;
  localparam int LCOL_W = 7;
  localparam int BANKS_PER_RANK = 32;
  localparam int NUM_BANKS = MAX_RANKS * BANKS_PER_RANK;
  localparam int BANK_IDX_W = RANK_W + BG_W + BA_W;

  // PHY interface
  localparam int NUM_PHASES = 8;
  localparam int PHASE_W = 3;
  localparam int NUM_SLOTS = 2;
  localparam int UI_W = 40;
  localparam int NUM_UI = 16;
  localparam int BURST_W = UI_W * NUM_UI;
  localparam int MR_W = 8;

  // queues
  localparam int RQ_DEPTH = 64;
  localparam int RQ_IDX_W = 6;
  localparam int WQ_DEPTH = 32;
  localparam int WQ_IDX_W = 5;
  localparam int WQ_CNT_W = WQ_IDX_W + 1;
  // caps on rows opened ahead of their column commands
  localparam int AHEAD_W = 6;

  // reorder buffer
  localparam int ROB_DEPTH = 128;
  localparam int ROB_IDX_W = 7;
  localparam int ROB_QUOTA = 32;
  localparam int FWD_DEPTH = 4;

  // register block
  localparam int APB_ADDR_W = 12;

  // timing fields
  localparam int TIM_W = 12;
  localparam int REFI_W = 16;

  // ECC
  localparam int NUM_CW = 8;
  localparam int SYM_W = 8;
  localparam int CW_SYMS = 10;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } tmc_axi_resp_e;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10,
    AXI_BURST_RSVD  = 2'b11
  } tmc_axi_burst_e;

  // commands on the PHY interface
  typedef enum logic [4:0] {
    CMD_NOP   = 5'd0,
    CMD_ACT   = 5'd1,
    CMD_RD    = 5'd2,
    CMD_RDA   = 5'd3,
    CMD_WR    = 5'd4,
    CMD_WRA   = 5'd5,
    CMD_PREPB = 5'd6,
    CMD_PREAB = 5'd7,
    CMD_REFAB = 5'd8,
    CMD_REFSB = 5'd9,
    CMD_RFMAB = 5'd10,
    CMD_MRW   = 5'd11,
    CMD_MRR   = 5'd12,
    CMD_MPC   = 5'd13,
    CMD_PDE   = 5'd14,
    CMD_PDX   = 5'd15,
    CMD_SRE   = 5'd16,
    CMD_SRX   = 5'd17
  } tmc_cmd_e;

  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } tmc_page_e;

  // origin of a read burst, carried with it from issue to return
  typedef enum logic [1:0] {
    RD_HOST  = 2'd0,
    RD_RMW   = 2'd1,
    RD_SCRUB = 2'd2,
    RD_MRR   = 2'd3
  } tmc_rd_kind_e;

  typedef enum logic [2:0] {
    ECC_OK     = 3'd0,
    ECC_CE     = 3'd1,
    ECC_UE     = 3'd2,
    ECC_POISON = 3'd3,
    ECC_FENCED = 3'd4
  } tmc_ecc_status_e;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   ba;
    logic [ROW_W-1:0]  row;
    logic [LCOL_W-1:0] col;
  } tmc_daddr_t;

  // one command slot of the PHY interface
  typedef struct packed {
    logic               valid;
    logic [PHASE_W-1:0] phase;
    tmc_cmd_e           cmd;
    logic [RANK_W-1:0]  rank;
    logic [BG_W-1:0]    bg;
    logic [BA_W-1:0]    ba;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [MR_W-1:0]    mra;
    logic [MR_W-1:0]    mrd;
  } tmc_phy_cmd_t;

  typedef struct packed {
    tmc_rd_kind_e         kind;
    logic [ROB_IDX_W-1:0] idx;
  } tmc_tag_t;

  // an issued command with the tag of its data
  typedef struct packed {
    tmc_phy_cmd_t cmd;
    tmc_tag_t     tag;
  } tmc_issue_t;

  // a line request after the address map and lookups
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [QOS_W-1:0]       qos;
    logic [LINE_ADDR_W-1:0] line;
    tmc_daddr_t             addr;
    logic                   wq_hit;
    logic [WQ_IDX_W-1:0]    wq_idx;
    logic                   row_hit;
  } tmc_req_t;

  // a port's line request, before the subchannel is chosen
  typedef struct packed {
    logic     sc;
    tmc_req_t req;
  } tmc_line_req_t;

  typedef struct packed {
    tmc_req_t             req;
    logic [ROB_IDX_W-1:0] slot;
  } tmc_rd_ins_t;

  typedef struct packed {
    logic              valid;
    tmc_cmd_e          cmd;
    logic [RANK_W-1:0] rank;
    logic [BA_W-1:0]   ba;
    logic [MR_W-1:0]   mra;
    logic [MR_W-1:0]   mrd;
    logic              drain;
    logic              block_act;
  } tmc_maint_req_t;

  // read burst descriptor handed to the reorder buffer at AR accept
  typedef struct packed {
    logic [11:0]         addr;
    logic [7:0]          len;
    logic [2:0]          size;
    tmc_axi_burst_e      burst;
    logic [BLINES_W-1:0] nlines;
    tmc_axi_resp_e       resp;
  } tmc_ar_desc_t;

  // address map: one line-address bit per DRAM field bit, values of LINE_ADDR_W and up give 0
  typedef struct packed {
    logic [LSEL_W-1:0]                  sc_sel;
    logic [MAX_RANKS/2-1:0][LSEL_W-1:0] rank_sel;
    logic [BG_W-1:0][LSEL_W-1:0]        bg_sel;
    logic [BA_W-1:0][LSEL_W-1:0]        ba_sel;
    logic [ROW_W-1:0][LSEL_W-1:0]       row_sel;
    logic [LCOL_W-1:0][LSEL_W-1:0]      col_sel;
    logic [LINE_ADDR_W-1:0]             sc_xor;
    logic [BG_W-1:0][LINE_ADDR_W-1:0]   bg_xor;
    logic [BA_W-1:0][LINE_ADDR_W-1:0]   ba_xor;
  } tmc_amap_t;

  typedef struct packed {
    logic [NUM_PORTS-1:0]   port_en;
    logic                   ecc_en;
    logic                   dev_x8;
    logic                   two_ranks;
    logic                   banks32;
    logic [LINE_ADDR_W:0]   capacity_lines;
    tmc_amap_t              amap;
    logic [15:0][QOS_W-1:0] qos_class;
    logic [WQ_CNT_W-1:0]    wq_hwm;
    logic [WQ_CNT_W-1:0]    wq_lwm;
    logic [7:0]             max_batch;
    logic [AHEAD_W-1:0]     ahead_current;
    logic [AHEAD_W-1:0]     ahead_next;
    logic [15:0]            age_cap;
    tmc_page_e              page_policy;
    logic [15:0]            idle_timer;
    logic [TIM_W-1:0]       phy_rd_lat;
    logic [TIM_W-1:0]       phy_wr_off;
    logic [7:0]             rd_window;
  } tmc_cfg_t;

  // one timing set, every field in CK
  typedef struct packed {
    logic [TIM_W-1:0]  t_rcd;
    logic [TIM_W-1:0]  t_rp;
    logic [TIM_W-1:0]  t_ras;
    logic [TIM_W-1:0]  t_rc;
    logic [TIM_W-1:0]  t_rrd_s;
    logic [TIM_W-1:0]  t_rrd_l;
    logic [TIM_W-1:0]  t_faw;
    logic [TIM_W-1:0]  t_ccd_s;
    logic [TIM_W-1:0]  t_ccd_l;
    logic [TIM_W-1:0]  t_ccd_l_wr;
    logic [TIM_W-1:0]  t_wtr_s;
    logic [TIM_W-1:0]  t_wtr_l;
    logic [TIM_W-1:0]  t_rtp;
    logic [TIM_W-1:0]  t_wr;
    logic [TIM_W-1:0]  cl;
    logic [TIM_W-1:0]  cwl;
    logic [TIM_W-1:0]  t_rtrs;
    logic [TIM_W-1:0]  t_rtw;
    logic [TIM_W-1:0]  t_rfc;
    logic [TIM_W-1:0]  t_rfcsb;
    logic [TIM_W-1:0]  t_refsbrd;
    logic [TIM_W-1:0]  t_rfm;
    logic [TIM_W-1:0]  t_mrw;
    logic [TIM_W-1:0]  t_mrd;
    logic [TIM_W-1:0]  t_mrr;
    logic [TIM_W-1:0]  t_xp;
    logic [TIM_W-1:0]  t_xs;
    logic [TIM_W-1:0]  t_cpded;
    logic [REFI_W-1:0] t_refi;
    logic [TIM_W-1:0]  t_abo;
    logic [TIM_W-1:0]  t_alert_quiet;
    logic [TIM_W-1:0]  t_rdpden;
    logic [TIM_W-1:0]  t_wrpden;
  } tmc_timing_t;

  // legal phases of the rank-wide commands in the current cycle
  typedef struct packed {
    logic [NUM_PHASES-1:0]                prea;
    logic [NUM_PHASES-1:0]                refab;
    logic [(1<<BA_W)-1:0][NUM_PHASES-1:0] refsb;
    logic [NUM_PHASES-1:0]                rfm;
    logic [NUM_PHASES-1:0]                mrw;
    logic [NUM_PHASES-1:0]                mrr;
    logic [NUM_PHASES-1:0]                mpc;
    logic [NUM_PHASES-1:0]                pde;
    logic [NUM_PHASES-1:0]                pdx;
    logic [NUM_PHASES-1:0]                sre;
    logic [NUM_PHASES-1:0]                srx;
  } tmc_rank_mask_t;

  // per-subchannel events and status towards the register block
  typedef struct packed {
    logic phy_timeout;
    logic fenced;
    logic wq_discard;
    logic rdata_unexpected;
  } tmc_sc_status_t;

  // maintenance request classes, highest first
  typedef enum logic [2:0] {
    MPRI_NONE    = 3'd0,
    MPRI_OPP     = 3'd1,
    MPRI_NORMAL  = 3'd2,
    MPRI_RAA     = 3'd3,
    MPRI_CADENCE = 3'd4,
    MPRI_URGENT  = 3'd5,
    MPRI_ABO     = 3'd6
  } tmc_mpri_e;

  // a maintenance source's request with its class
  typedef struct packed {
    tmc_maint_req_t req;
    tmc_mpri_e      pri;
  } tmc_maint_src_t;

  // power state of a rank, kept by the init and power sequencer from the issued commands
  typedef enum logic [1:0] {
    PWR_AWAKE = 2'd0,
    PWR_PD    = 2'd1,
    PWR_SR    = 2'd2
  } tmc_pwr_e;

  // Column-command and ACT gates from the PRAC manager, registered, per rank or bank or port.
  // The manager sees each command a cycle after it issues, so the rank and port ACT gates come
  // twice: as they stand, and as they will stand once one more ACT that the manager has not seen
  // is counted. A bank cannot take a second ACT in the next cycle, so its gate comes once.
  // The precharge gate holds PREpb off a rank that is being drained for its PREab.
  typedef struct packed {
    logic [MAX_RANKS-1:0] pre_block;
    logic [MAX_RANKS-1:0] act_block;
    logic [MAX_RANKS-1:0] act_block_next;
    logic [MAX_RANKS-1:0] rd_block;
    logic [MAX_RANKS-1:0] wr_block;
    logic [NUM_BANKS-1:0] bank_act_block;
    logic [NUM_PORTS-1:0] port_act_block;
    logic [NUM_PORTS-1:0] port_act_block_next;
  } tmc_act_gate_t;

  // refresh engine settings
  typedef struct packed {
    logic       enable;
    logic       same_bank;
    logic [3:0] postpone_max;
    logic [3:0] pullin_max;
  } tmc_ref_cfg_t;

  // PRAC manager settings
  typedef struct packed {
    logic        prac_en;
    logic [2:0]  rfm_count;
    logic [1:0]  act_limit;
    logic        ts_en;
    logic [15:0] ts_period;
    logic [11:0] ts_lead;
    logic [3:0]  ts_ref_every;
    logic        raa_en;
    logic [10:0] raa_imt;
    logic [10:0] raa_mmt;
    logic [10:0] raa_rfm_dec;
    logic [10:0] raa_ref_dec;
    logic        thr_en;
    logic [19:0] thr_interval;
    logic [7:0]  thr_alerts;
    logic [11:0] thr_budget;
  } tmc_prac_cfg_t;

  // PRAC manager and refresh engine status of one subchannel
  typedef struct packed {
    logic [31:0]               alert_count;
    logic                      alert_event;
    logic                      throttled;
    logic                      throttle_on;
    logic [MAX_RANKS-1:0]      obligation;
    logic                      raa_rfm;
    logic                      refsb_fallback;
    logic [MAX_RANKS-1:0][4:0] ref_debt;
  } tmc_maint_status_t;

  // RAS logger and patrol scrubber settings
  typedef struct packed {
    logic [15:0]            ce_threshold;
    logic                   scrub_en;
    logic [23:0]            scrub_interval;
    logic [LINE_ADDR_W-1:0] scrub_start;
    logic [LINE_ADDR_W-1:0] scrub_end;
  } tmc_ras_cfg_t;

  // one error record
  typedef struct packed {
    logic               valid;
    tmc_ecc_status_e    kind;
    logic               scrub;
    tmc_daddr_t         addr;
    logic [2:0]         codeword;
    logic [2*SYM_W-1:0] syndrome;
    logic [3:0]         device;
  } tmc_err_rec_t;

  // RAS status of one subchannel
  typedef struct packed {
    logic [15:0]  ce_count;
    logic [15:0]  ue_count;
    tmc_err_rec_t first;
    tmc_err_rec_t last;
    logic         ce_over;
    logic         ue_event;
  } tmc_ras_status_t;

  // init program instruction, two registers in the table
  typedef enum logic [2:0] {
    SEQ_END   = 3'd0,
    SEQ_MRW   = 3'd1,
    SEQ_MRR   = 3'd2,
    SEQ_MPC   = 3'd3,
    SEQ_WAIT  = 3'd4,
    SEQ_RESET = 3'd5
  } tmc_seq_op_e;

  typedef struct packed {
    tmc_seq_op_e          op;
    logic [NUM_SC-1:0]    sc_mask;
    logic [MAX_RANKS-1:0] rank_mask;
    logic [MR_W-1:0]      mra;
    logic [MR_W-1:0]      mrd;
    logic [19:0]          wait_cycles;
  } tmc_seq_instr_t;

  localparam int SEQ_DEPTH = 64;
  localparam int SEQ_IDX_W = 6;

  // The sequencer's requests reach the slots a few cycles after it decides them, so the cadence
  // window it sees opens this many cycles ahead of the cadence lead. A PDE or SRE needs four
  // cycles, and a timing set copy decided just before the window needs five, because the slots
  // stay owned for five cycles after that decision.
  localparam int TS_SEQ_AHEAD = 5;

  // init and power sequencer settings and requests
  typedef struct packed {
    logic [SEQ_IDX_W-1:0] cold_entry;
    logic [SEQ_IDX_W-1:0] speed_entry;
    logic                 cold_start;
    logic                 speed_change;
    logic                 shadow_apply;
    logic                 pd_en;
    logic [15:0]          pd_idle;
    logic [MAX_RANKS-1:0] sr_req;
  } tmc_seq_cfg_t;

  // init and power sequencer status
  typedef struct packed {
    logic                                  busy;
    logic                                  init_done;
    logic                                  done_event;
    logic                                  cmd_rejected;
    logic [NUM_SC-1:0][MAX_RANKS-1:0][1:0] pwr;
    logic [NUM_SC-1:0][MR_W-1:0]           mrr_data;
    logic                                  mrr_valid;
  } tmc_seq_status_t;

  function automatic logic is_two_ck(tmc_cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_MRW, CMD_MRR};
  endfunction

  function automatic logic is_column(tmc_cmd_e cmd);
    return cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  endfunction

  // the whole address is taken so callers need not pick fields apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_IDX_W-1:0] bank_index(tmc_daddr_t a);
    return {a.rank, a.bg, a.ba};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // pull-in limit of the refresh debt, shared by the refresh engine and the sequencer's gate
  function automatic logic [3:0] ref_pullin_limit(logic [3:0] pullin_max);
    return pullin_max > 4'd8 ? 4'd8 : pullin_max;
  endfunction

endpackage
