// Testbench types: pin bundles of tmc_top and shared descriptors
package tmc_tb_types_pkg;
  import tmc_pkg::*;

  localparam int TB_ID_W = 8;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;
  localparam longint LONG_AGO = -64'sd1_000_000_000;

  // inputs of tmc_top, driven by the testbench
  typedef struct packed {
    logic                                    rst_n;
    logic [NUM_PORTS-1:0]                    awvalid;
    logic [NUM_PORTS-1:0][TB_ID_W-1:0]       awid;
    logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]    awaddr;
    logic [NUM_PORTS-1:0][7:0]               awlen;
    logic [NUM_PORTS-1:0][2:0]               awsize;
    logic [NUM_PORTS-1:0][1:0]               awburst;
    logic [NUM_PORTS-1:0]                    awlock;
    logic [NUM_PORTS-1:0][3:0]               awcache;
    logic [NUM_PORTS-1:0][2:0]               awprot;
    logic [NUM_PORTS-1:0][3:0]               awqos;
    logic [NUM_PORTS-1:0]                    wvalid;
    logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]    wdata;
    logic [NUM_PORTS-1:0][AXI_STRB_W-1:0]    wstrb;
    logic [NUM_PORTS-1:0]                    wlast;
    logic [NUM_PORTS-1:0]                    bready;
    logic [NUM_PORTS-1:0]                    arvalid;
    logic [NUM_PORTS-1:0][TB_ID_W-1:0]       arid;
    logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]    araddr;
    logic [NUM_PORTS-1:0][7:0]               arlen;
    logic [NUM_PORTS-1:0][2:0]               arsize;
    logic [NUM_PORTS-1:0][1:0]               arburst;
    logic [NUM_PORTS-1:0]                    arlock;
    logic [NUM_PORTS-1:0][3:0]               arcache;
    logic [NUM_PORTS-1:0][2:0]               arprot;
    logic [NUM_PORTS-1:0][3:0]               arqos;
    logic [NUM_PORTS-1:0]                    rready;
    logic                                    psel;
    logic                                    penable;
    logic                                    pwrite;
    logic [APB_ADDR_W-1:0]                   paddr;
    logic [31:0]                             pwdata;
    logic [3:0]                              pstrb;
    logic [2:0]                              pprot;
    logic [NUM_SC-1:0][NUM_UI-1:0][UI_W-1:0] phy_rdata;
    logic [NUM_SC-1:0][NUM_UI-1:0]           phy_rdata_valid;
    logic [NUM_SC-1:0]                       phy_alert;
    logic [NUM_SC-1:0]                       phy_ready;
    logic [NUM_SC-1:0]                       phy_clk_chg_ack;
    logic [NUM_SC-1:0]                       temp_high;
  } tb_dut_in_t;

  // outputs of tmc_top, sampled by the testbench
  typedef struct packed {
    logic [NUM_PORTS-1:0]                     awready;
    logic [NUM_PORTS-1:0]                     wready;
    logic [NUM_PORTS-1:0]                     bvalid;
    logic [NUM_PORTS-1:0][TB_ID_W-1:0]        bid;
    logic [NUM_PORTS-1:0][1:0]                bresp;
    logic [NUM_PORTS-1:0]                     arready;
    logic [NUM_PORTS-1:0]                     rvalid;
    logic [NUM_PORTS-1:0][TB_ID_W-1:0]        rid;
    logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]     rdata;
    logic [NUM_PORTS-1:0][1:0]                rresp;
    logic [NUM_PORTS-1:0]                     rlast;
    logic                                     pready;
    logic [31:0]                              prdata;
    logic                                     pslverr;
    tmc_phy_cmd_t [NUM_SC-1:0][NUM_SLOTS-1:0] phy_cmd;
    logic [NUM_SC-1:0][NUM_UI-1:0][UI_W-1:0]  phy_wdata;
    logic [NUM_SC-1:0][NUM_UI-1:0]            phy_wdata_en;
    logic [NUM_SC-1:0]                        dram_reset_n;
    logic [NUM_SC-1:0]                        phy_clk_chg_req;
    logic                                     irq;
  } tb_dut_out_t;

  // Scheduler state read by hierarchical reference for the idle-cause statistics. It is a
  // diagnostic probe only: no check of the design's behaviour depends on it.
  localparam int RQ_COUNT_W = RQ_IDX_W + 1;

  // Gates of stage 1 that hold a queued miss to a closed bank whose ACT timing is met, in the
  // order in which a held entry is charged to one of them
  typedef enum int {
    GATE_REFRESH,
    GATE_PRAC,
    GATE_PORT,
    GATE_CAP_CURRENT,
    GATE_CAP_NEXT,
    GATE_RECHECK
  } tb_act_gate_e;

  localparam int NUM_ACT_GATES = int'(GATE_RECHECK) + 1;

  // outcome of an ACT candidate in stage 3, where the slot may be taken by maintenance or by
  // the precharge of another candidate
  typedef enum logic [2:0] {
    ROW_NONE,
    ROW_ISSUED,
    ROW_TAKEN,
    ROW_SAME_BANK,
    ROW_GATE,
    ROW_TIMING,
    ROW_CA
  } tb_row_outcome_e;

  typedef struct packed {
    logic col_cand;
    logic col_issued;
    logic col_fwd;
    logic row_cand;
    logic row_issued;
    logic row_maint;
    logic drain;
    logic rq_empty;
    logic wq_empty;
    logic write_mode;
    // read queue occupancy
    logic [RQ_COUNT_W-1:0] rq_count;
    logic [WQ_CNT_W-1:0] wq_count;
    // stage 1, per rank: queued misses, those to a closed bank, those whose ACT timing is met,
    // those ready for the row pick, and the held ones by the first gate that holds them, with
    // the closed banks that misses wait for
    logic [MAX_RANKS-1:0] miss;
    logic [MAX_RANKS-1:0] miss_closed;
    logic [MAX_RANKS-1:0] miss_timed;
    logic [NUM_BANKS-1:0] miss_banks;
    logic [MAX_RANKS-1:0] miss_ready;
    logic [MAX_RANKS-1:0][NUM_ACT_GATES-1:0][7:0] miss_held;
    logic [MAX_RANKS-1:0] drain_rank;
    // stage 3: the ACT candidate and its outcome, or a precharge candidate, and an ACT of the
    // second candidate
    tb_row_outcome_e act_outcome;
    logic [RANK_W-1:0] act_rank;
    logic [BANK_IDX_W-1:0] act_bank;
    logic pre_cand;
    logic act_second;
  } tb_sched_probe_t;

  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [MASK_W-1:0] line_mask_t;
  typedef logic [NUM_UI-1:0][UI_W-1:0] burst_t;

  // DRAM location of one line: {rank, bg, ba, row, line column}
  typedef logic [RANK_W+BG_W+BA_W+ROW_W+LCOL_W-1:0] dram_key_t;

  typedef struct {
    int         sc;
    tmc_daddr_t addr;
  } dram_loc_t;

  typedef enum int {
    EVENT_FORWARD,
    EVENT_MERGE,
    EVENT_RMW
  } tb_event_e;

  typedef enum int {
    ECC_RESULT_CLEAN,
    ECC_RESULT_CORRECTED,
    ECC_RESULT_UNCORRECTABLE,
    ECC_RESULT_POISON
  } tb_ecc_result_e;

  // a traffic pattern as the throughput bound sees it, per subchannel
  typedef struct {
    longint reads;
    longint writes;
    longint activates;
    int     bank_groups;
    int     ranks;
  } tb_pattern_t;

endpackage
