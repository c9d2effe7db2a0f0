// Insert arbitration from the four ports into the subchannel queues.
// Each subchannel takes one read and one write insert per cycle. We pick the winner one cycle
// ahead and register only its port number, so the insert is a 4-to-1 select of the port offer
// registers. The pick skips a port that is being presented, because its offer may change after
// a grant, so one port inserts at most every other cycle in each direction.
module tmc_host_arb
  import tmc_pkg::*;
(
  input  logic                                         clk,
  input  logic                                         rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // the QoS class already travels with each request
  input  tmc_cfg_t                                     i_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  // sequencer quiesce: no grant while high
  input  logic                                         i_hold,
  // port read line requests
  input  logic          [NUM_PORTS-1:0]                i_rd_req_valid,
  input  tmc_line_req_t [NUM_PORTS-1:0]                i_rd_req,
  output logic          [NUM_PORTS-1:0]                o_rd_req_grant,
  // port write line requests
  input  logic          [NUM_PORTS-1:0]                i_wr_req_valid,
  input  tmc_line_req_t [NUM_PORTS-1:0]                i_wr_req,
  input  logic          [NUM_PORTS-1:0][   LINE_W-1:0] i_wr_data,
  input  logic          [NUM_PORTS-1:0][   MASK_W-1:0] i_wr_mask,
  output logic          [NUM_PORTS-1:0]                o_wr_req_grant,
  // reorder buffer slots
  input  logic          [   NUM_SC-1:0]                i_rob_slot_avail,
  input  logic          [   NUM_SC-1:0][ROB_IDX_W-1:0] i_rob_slot,
  input  logic          [NUM_PORTS-1:0][   NUM_SC-1:0] i_rob_quota_ok,
  output logic          [   NUM_SC-1:0]                o_rob_alloc,
  output logic          [   NUM_SC-1:0][   PORT_W-1:0] o_rob_alloc_port,
  // subchannel inserts
  output logic          [   NUM_SC-1:0]                o_rd_ins_valid,
  output tmc_rd_ins_t   [   NUM_SC-1:0]                o_rd_ins,
  input  logic          [   NUM_SC-1:0]                i_rq_ready,
  output logic          [   NUM_SC-1:0]                o_wr_ins_valid,
  output tmc_req_t      [   NUM_SC-1:0]                o_wr_ins,
  output logic          [   NUM_SC-1:0][   LINE_W-1:0] o_wr_ins_data,
  output logic          [   NUM_SC-1:0][   MASK_W-1:0] o_wr_ins_mask,
  input  logic          [   NUM_SC-1:0]                i_wr_ins_ready
);

  typedef logic [NUM_PORTS-1:0] port_vec_t;
  typedef logic [NUM_PORTS-1:0][QOS_W-1:0] port_qos_t;
  typedef logic [NUM_QOS-1:0][PORT_W-1:0] class_ptr_t;

  // winner among the candidates: top class first, then the next port after that class's pointer
  function automatic logic [PORT_W-1:0] pick(port_vec_t cand, port_qos_t qos, class_ptr_t last);
    logic      [ QOS_W-1:0] top;
    port_vec_t              top_cand;
    logic      [PORT_W-1:0] p;
    logic      [PORT_W-1:0] winner;

    top = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (cand[i] && qos[i] > top) begin
        top = qos[i];
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      top_cand[i] = cand[i] && qos[i] == top;
    end
    winner = '0;
    for (int k = NUM_PORTS; k >= 1; k--) begin
      p = last[top] + PORT_W'(k);
      if (top_cand[p]) begin
        winner = p;
      end
    end
    return winner;
  endfunction

  port_qos_t                           rd_qos;
  port_qos_t                           wr_qos;
  port_vec_t                           rd_shown;
  port_vec_t                           wr_shown;
  port_vec_t  [NUM_SC-1:0]             rd_cand;
  port_vec_t  [NUM_SC-1:0]             wr_cand;
  logic       [NUM_SC-1:0][PORT_W-1:0] rd_pick;
  logic       [NUM_SC-1:0][PORT_W-1:0] wr_pick;
  logic       [NUM_SC-1:0]             wr_grant;
  class_ptr_t [NUM_SC-1:0]             rd_last_r;
  class_ptr_t [NUM_SC-1:0]             wr_last_r;
  logic       [NUM_SC-1:0]             rd_win_valid_r;
  logic       [NUM_SC-1:0][PORT_W-1:0] rd_win_r;
  logic       [NUM_SC-1:0]             wr_win_valid_r;
  logic       [NUM_SC-1:0][PORT_W-1:0] wr_win_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_qos
    assign rd_qos[p] = i_rd_req[p].req.qos;
    assign wr_qos[p] = i_wr_req[p].req.qos;
  end

  // ports presented this cycle
  always_comb begin
    rd_shown = '0;
    wr_shown = '0;
    for (int s = 0; s < NUM_SC; s++) begin
      if (rd_win_valid_r[s]) begin
        rd_shown[rd_win_r[s]] = 1'b1;
      end
      if (wr_win_valid_r[s]) begin
        wr_shown[wr_win_r[s]] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NUM_SC; s++) begin : g_sc
    // candidates for the next cycle
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cand
      assign rd_cand[s][p] = i_rd_req_valid[p] && !rd_shown[p] && (i_rd_req[p].sc == 1'(s))
          && i_rq_ready[s] && i_rob_slot_avail[s] && i_rob_quota_ok[p][s];
      assign wr_cand[s][p] = i_wr_req_valid[p] && !wr_shown[p] && (i_wr_req[p].sc == 1'(s));
    end

    assign rd_pick[s] = pick(rd_cand[s], rd_qos, rd_last_r[s]);
    assign wr_pick[s] = pick(wr_cand[s], wr_qos, wr_last_r[s]);

    // The room and quota seen at the pick are one cycle old at the insert, so they are checked
    // again there. A winner that fails the check is dropped and competes again.
    assign o_rd_ins_valid[s] = rd_win_valid_r[s] && !i_hold && i_rq_ready[s]
        && i_rob_slot_avail[s] && i_rob_quota_ok[rd_win_r[s]][s];
    assign o_rd_ins[s].req = i_rd_req[rd_win_r[s]].req;
    assign o_rd_ins[s].slot = i_rob_slot[s];
    assign o_rob_alloc[s] = o_rd_ins_valid[s];
    assign o_rob_alloc_port[s] = rd_win_r[s];

    assign o_wr_ins_valid[s] = wr_win_valid_r[s] && !i_hold;
    assign o_wr_ins[s] = i_wr_req[wr_win_r[s]].req;
    assign o_wr_ins_data[s] = i_wr_data[wr_win_r[s]];
    assign o_wr_ins_mask[s] = i_wr_mask[wr_win_r[s]];
    assign wr_grant[s] = o_wr_ins_valid[s] && i_wr_ins_ready[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_last_r[s]      <= '0;
        wr_last_r[s]      <= '0;
        rd_win_valid_r[s] <= 1'b0;
        wr_win_valid_r[s] <= 1'b0;
        rd_win_r[s]       <= '0;
        wr_win_r[s]       <= '0;
      end else begin
        rd_win_valid_r[s] <= |rd_cand[s];
        wr_win_valid_r[s] <= |wr_cand[s];
        rd_win_r[s]       <= rd_pick[s];
        wr_win_r[s]       <= wr_pick[s];
        if (|rd_cand[s]) begin
          rd_last_r[s][rd_qos[rd_pick[s]]] <= rd_pick[s];
        end
        if (|wr_cand[s]) begin
          wr_last_r[s][wr_qos[wr_pick[s]]] <= wr_pick[s];
        end
      end
    end
  end

  // grants back to the ports
  always_comb begin
    o_rd_req_grant = '0;
    o_wr_req_grant = '0;
    for (int s = 0; s < NUM_SC; s++) begin
      if (o_rd_ins_valid[s]) begin
        o_rd_req_grant[rd_win_r[s]] = 1'b1;
      end
      if (wr_grant[s]) begin
        o_wr_req_grant[wr_win_r[s]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_SC-1:0] rd_top_ok;
  logic [NUM_SC-1:0] wr_top_ok;

  always_comb begin
    rd_top_ok = '1;
    wr_top_ok = '1;
    for (int s = 0; s < NUM_SC; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_cand[s][p] && rd_qos[p] > rd_qos[rd_pick[s]]) begin
          rd_top_ok[s] = 1'b0;
        end
        if (wr_cand[s][p] && wr_qos[p] > wr_qos[wr_pick[s]]) begin
          wr_top_ok[s] = 1'b0;
        end
      end
    end
  end

  // a winner's offer is still there when it is presented
  for (genvar s = 0; s < NUM_SC; s++) begin : g_assert_sc
    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_win_valid_r[s] |-> i_rd_req_valid[rd_win_r[s]] && i_rd_req[rd_win_r[s]].sc == 1'(s))
    else $error("read winner lost its request before the insert");
    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_win_valid_r[s] |-> i_wr_req_valid[wr_win_r[s]] && i_wr_req[wr_win_r[s]].sc == 1'(s))
    else $error("write winner lost its request before the insert");
    a_rd_winner :
    assert property (@(posedge clk) disable iff (!rst_n) |rd_cand[s] |-> rd_cand[s][rd_pick[s]])
    else $error("read pick of a port that was not a candidate");
    a_wr_winner :
    assert property (@(posedge clk) disable iff (!rst_n) |wr_cand[s] |-> wr_cand[s][wr_pick[s]])
    else $error("write pick of a port that was not a candidate");
    a_rd_top :
    assert property (@(posedge clk) disable iff (!rst_n) |rd_cand[s] |-> rd_top_ok[s])
    else $error("read pick skipped a higher QoS class");
    a_wr_top :
    assert property (@(posedge clk) disable iff (!rst_n) |wr_cand[s] |-> wr_top_ok[s])
    else $error("write pick skipped a higher QoS class");
  end

  a_one_rd_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    &rd_win_valid_r |-> rd_win_r[0] != rd_win_r[1])
  else $error("one port presented to both subchannels");
  a_one_wr_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    &wr_win_valid_r |-> wr_win_r[0] != wr_win_r[1])
  else $error("one port presented to both subchannels");
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    i_hold |-> !(|o_rd_req_grant) && !(|o_wr_req_grant) && !(|o_rob_alloc))
  else $error("grant while the host is held");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_port
    a_rd_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) o_rd_req_grant[p] |-> i_rd_req_valid[p])
    else $error("read grant without request");
    a_wr_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) o_wr_req_grant[p] |-> i_wr_req_valid[p])
    else $error("write grant without request");
  end
`endif

endmodule
