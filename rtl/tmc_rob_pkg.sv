// Reorder buffer sizes and internal records
package tmc_rob_pkg;

  import tmc_pkg::*;

  localparam int SC_W = 1;

  // outstanding bursts per port
  localparam int BURSTS = 64;
  localparam int BURST_IDX_W = 6;

  // line ring per port, one entry per allocated line in allocation order
  localparam int RING_DEPTH = 64;
  localparam int RING_IDX_W = 6;

  // lines buffered between a bank read and the R register, per port
  localparam int LINE_DEPTH = 2;
  localparam int LINE_CNT_W = 2;

  localparam int BADDR_W = 12;
  localparam int BEATS_W = 8;
  localparam int VISITS_W = 7;
  localparam int QUOTA_W = 6;
  localparam int HALF_W = LINE_W / 2;

  // owner of an allocated slot
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [BURST_IDX_W-1:0] burst;
    logic                   first;
  } tmc_rob_meta_t;

  // a slot in one of the banks
  typedef struct packed {
    logic [SC_W-1:0]      bank;
    logic [ROB_IDX_W-1:0] slot;
  } tmc_rob_loc_t;

  // lines of a WRAP burst, which covers at most eight
  localparam int WRAP_K_W = 3;

  // the part of a burst record read only when the burst is picked, kept in a RAM per port, with
  // the ring position of its first line
  typedef struct packed {
    logic [BADDR_W-1:0]    addr;
    logic [BEATS_W-1:0]    len;
    logic [2:0]            size;
    logic                  wrap;
    logic [3:0]            wrap_log;
    tmc_axi_resp_e         resp;
    logic [VISITS_W-1:0]   visits;
    logic                  revisit;
    logic [WRAP_K_W-1:0]   kmask;
    logic [RING_IDX_W-1:0] base;
  } tmc_rob_burst_t;

  // a burst waiting for its lines, in allocation order
  typedef struct packed {
    logic [BURST_IDX_W-1:0] burst;
    logic [BLINES_W-1:0]    lines;
  } tmc_rob_alloc_t;

  // walker setup of a picked burst
  typedef struct packed {
    logic [RING_IDX_W-1:0] base;
    logic [RING_IDX_W-1:0] kmask;
    logic [VISITS_W-1:0]   visits;
    logic                  revisit;
  } tmc_rob_walk_t;

  // a selected burst, handed from the fetch side to the beat side
  typedef struct packed {
    logic [BURST_IDX_W-1:0] burst;
    logic [BADDR_W-1:0]     addr;
    logic [BEATS_W-1:0]     len;
    logic [2:0]             size;
    logic                   wrap;
    logic [BADDR_W-1:0]     wrap_mask;
    logic                   err_burst;
    tmc_axi_resp_e          resp;
  } tmc_rob_start_t;

  // one line fetch; its data arrives in the next cycle
  typedef struct packed {
    tmc_rob_loc_t loc;
    logic         free;
    logic         bypass;
  } tmc_rob_fetch_t;

endpackage
