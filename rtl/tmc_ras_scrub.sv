// Patrol scrubber: one line at a time, in line-address order, through the read queues
//
// We map the current line with the host address map, skip it if it lies past the capacity, and
// insert its read into its subchannel once the interval since the last scrub read has passed. A
// correctable result is offered back as a write-back, which we withdraw as soon as a write to the
// line has been inserted or issued since the read went in. Then the walk moves to the next line
// and wraps from scrub_end to scrub_start.
module tmc_ras_scrub
  import tmc_pkg::*;
(
  input  logic                                                      clk,
  input  logic                                                      rst_n,
  // only the address map and the capacity are used
  /* verilator lint_off UNUSEDSIGNAL */
  input  tmc_cfg_t                                                  i_cfg,
  input  tmc_ras_cfg_t                                              i_ras_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                                      i_hold,
  input  logic            [NUM_SC-1:0]                              i_fenced,
  // scrub read
  output logic            [NUM_SC-1:0]                              o_rd_valid,
  output tmc_req_t                                                  o_rd,
  input  logic            [NUM_SC-1:0]                              i_rd_ready,
  input  logic            [NUM_SC-1:0]                              i_ret_valid,
  input  tmc_ecc_status_e [NUM_SC-1:0]                              i_ret_status,
  input  logic            [NUM_SC-1:0][LINE_W-1:0]                  i_ret_data,
  // write-back
  output logic            [NUM_SC-1:0]                              o_wr_valid,
  output tmc_req_t                                                  o_wr,
  output logic            [LINE_W-1:0]                              o_wr_data,
  input  logic            [NUM_SC-1:0]                              i_wr_ready,
  // host writes to a line, inserted (index 0) or issued (index 1)
  input  logic            [NUM_SC-1:0][       1:0]                  i_wr_event_valid,
  input  logic            [NUM_SC-1:0][       1:0][LINE_ADDR_W-1:0] i_wr_event_line
);

  typedef enum logic [2:0] {
    SCRUB_OFF,
    SCRUB_MAP,
    SCRUB_READ,
    SCRUB_RETURN,
    SCRUB_WRITE
  } scrub_state_e;

  localparam int WAIT_W = 24;

  scrub_state_e                                    state_r;
  scrub_state_e                                    state_nxt;
  logic         [LINE_ADDR_W-1:0]                  line_r;
  logic         [LINE_ADDR_W-1:0]                  line_nxt;
  logic                                            sc_r;
  tmc_daddr_t                                      addr_r;
  logic         [     WAIT_W-1:0]                  wait_r;
  logic                                            dirty_r;
  logic         [            1:0]                  event_valid_r;
  logic         [            1:0][LINE_ADDR_W-1:0] event_line_r;
  logic         [     LINE_W-1:0]                  data_r;

  logic                                            map_sc;
  tmc_daddr_t                                      map_addr;
  logic                                            in_range;
  logic         [LINE_ADDR_W-1:0]                  next_line;
  logic         [LINE_ADDR_W-1:0]                  skip_line;
  logic                                            event_hit;
  logic                                            rd_offer;
  logic                                            rd_take;
  logic                                            returned;
  logic                                            wr_offer;
  logic                                            wr_take;
  logic                                            wr_lost;

  tmc_addr_map u_map (
    .i_amap(i_cfg.amap),
    .i_line(line_r),
    .o_sc  (map_sc),
    .o_addr(map_addr)
  );

  // walk order
  assign in_range  = {1'b0, line_r} < i_cfg.capacity_lines;
  assign next_line = line_r == i_ras_cfg.scrub_end ? i_ras_cfg.scrub_start : line_r + 1'b1;

  // Past the capacity every line up to the end of the range, or up to the top of the address
  // space when the range wraps through zero, is past it too, so we jump instead of walking.
  assign skip_line = line_r > i_ras_cfg.scrub_end ? '0 : i_ras_cfg.scrub_start;

  // writes seen since the scrub read went in
  always_comb begin
    event_hit = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if (event_valid_r[e] && event_line_r[e] == line_r) event_hit = 1'b1;
    end
  end

  // handshakes
  assign rd_offer = state_r == SCRUB_READ && wait_r == '0 && !i_hold && i_ras_cfg.scrub_en &&
    !i_fenced[sc_r];
  assign rd_take = rd_offer && i_rd_ready[sc_r];
  assign returned = state_r == SCRUB_RETURN && i_ret_valid[sc_r];
  assign wr_offer = state_r == SCRUB_WRITE && !dirty_r && !event_hit && !i_hold;
  assign wr_take = wr_offer && i_wr_ready[sc_r];
  assign wr_lost = state_r == SCRUB_WRITE && (dirty_r || event_hit);

  always_comb begin
    state_nxt = state_r;
    line_nxt  = line_r;
    unique case (state_r)
      SCRUB_OFF: begin
        if (i_ras_cfg.scrub_en) begin
          state_nxt = SCRUB_MAP;
          line_nxt  = i_ras_cfg.scrub_start;
        end
      end
      SCRUB_MAP: begin
        if (!i_ras_cfg.scrub_en) state_nxt = SCRUB_OFF;
        else if (in_range) state_nxt = SCRUB_READ;
        else line_nxt = skip_line;
      end
      // A fenced subchannel discards its queued scrub read and takes no new one, so its lines
      // are passed over.
      SCRUB_READ: begin
        if (!i_ras_cfg.scrub_en) begin
          state_nxt = SCRUB_OFF;
        end else if (i_fenced[sc_r]) begin
          state_nxt = SCRUB_MAP;
          line_nxt  = next_line;
        end else if (rd_take) begin
          state_nxt = SCRUB_RETURN;
        end
      end
      SCRUB_RETURN: begin
        if (returned && i_ret_status[sc_r] == ECC_CE && !i_fenced[sc_r]) begin
          state_nxt = SCRUB_WRITE;
        end else if (returned || i_fenced[sc_r]) begin
          state_nxt = i_ras_cfg.scrub_en ? SCRUB_MAP : SCRUB_OFF;
          line_nxt  = next_line;
        end
      end
      SCRUB_WRITE: begin
        if (wr_take || wr_lost) begin
          state_nxt = i_ras_cfg.scrub_en ? SCRUB_MAP : SCRUB_OFF;
          line_nxt  = next_line;
        end
      end
      default: state_nxt = SCRUB_OFF;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r       <= SCRUB_OFF;
      line_r        <= '0;
      sc_r          <= 1'b0;
      wait_r        <= '0;
      dirty_r       <= 1'b0;
      event_valid_r <= '0;
    end else begin
      state_r       <= state_nxt;
      line_r        <= line_nxt;
      event_valid_r <= i_wr_event_valid[sc_r];
      if (state_r == SCRUB_MAP) sc_r <= map_sc;

      // interval from one scrub read insert to the next
      if (rd_take) begin
        wait_r <= i_ras_cfg.scrub_interval == '0 ? '0 : i_ras_cfg.scrub_interval - 1'b1;
      end else if (wait_r != '0) begin
        wait_r <= wait_r - 1'b1;
      end

      // Events are registered, so the one seen in the insert cycle is from the cycle before and
      // does not count. The scheduler covers the cycle in which the write-back is taken.
      if (rd_take) dirty_r <= 1'b0;
      else if (state_r inside {SCRUB_RETURN, SCRUB_WRITE} && event_hit) dirty_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    event_line_r <= i_wr_event_line[sc_r];
    if (state_r == SCRUB_MAP) addr_r <= map_addr;
    if (returned) data_r <= i_ret_data[sc_r];
  end

  // requests
  always_comb begin
    o_rd      = '0;
    o_rd.line = line_r;
    o_rd.addr = addr_r;
    o_wr      = o_rd;
    o_wr_data = data_r;
    for (int s = 0; s < NUM_SC; s++) begin
      o_rd_valid[s] = rd_offer && sc_r == 1'(s);
      o_wr_valid[s] = wr_offer && sc_r == 1'(s);
    end
  end

`ifndef SYNTHESIS
  a_one_line_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !(|o_rd_valid && |o_wr_valid))
  else $error("scrub read and write-back offered together");

  a_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_ret_valid[sc_r] && !i_fenced[sc_r] |-> state_r == SCRUB_RETURN)
  else $error("scrub return with no scrub read outstanding");

  a_return_known :
  assert property (@(posedge clk) disable iff (!rst_n) returned |-> !$isunknown(i_ret_status[sc_r]))
  else $error("scrub return status unknown");

  a_no_read_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) i_hold |-> o_rd_valid == '0)
  else $error("scrub read offered in hold");

  a_line_in_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) |o_rd_valid |-> in_range)
  else $error("scrub read past the capacity");
`endif

endmodule
