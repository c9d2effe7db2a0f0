// Insert arbitration from the four ports into the subchannel queues.
// Each subchannel takes one read and one write insert per cycle. Among the ports that target
// it, the highest QoS class wins and a pointer per class rotates among equal ports. A read is
// only eligible with room in the read queue and a reorder slot within the port's quota; a write
// is presented first and granted only if the write queue takes it in the same cycle.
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
  port_vec_t  [NUM_SC-1:0]             rd_cand;
  port_vec_t  [NUM_SC-1:0]             wr_cand;
  logic       [NUM_SC-1:0][PORT_W-1:0] rd_win;
  logic       [NUM_SC-1:0][PORT_W-1:0] wr_win;
  logic       [NUM_SC-1:0]             wr_grant;
  class_ptr_t [NUM_SC-1:0]             rd_last_r;
  class_ptr_t [NUM_SC-1:0]             wr_last_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_qos
    assign rd_qos[p] = i_rd_req[p].req.qos;
    assign wr_qos[p] = i_wr_req[p].req.qos;
  end

  for (genvar s = 0; s < NUM_SC; s++) begin : g_sc
    // candidates
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cand
      assign rd_cand[s][p] = !i_hold && i_rd_req_valid[p] && (i_rd_req[p].sc == 1'(s))
          && i_rq_ready[s] && i_rob_slot_avail[s] && i_rob_quota_ok[p][s];
      assign wr_cand[s][p] = !i_hold && i_wr_req_valid[p] && (i_wr_req[p].sc == 1'(s));
    end

    assign rd_win[s]           = pick(rd_cand[s], rd_qos, rd_last_r[s]);
    assign wr_win[s]           = pick(wr_cand[s], wr_qos, wr_last_r[s]);

    // read insert with its reorder slot
    assign o_rd_ins_valid[s]   = |rd_cand[s];
    assign o_rd_ins[s].req     = i_rd_req[rd_win[s]].req;
    assign o_rd_ins[s].slot    = i_rob_slot[s];
    assign o_rob_alloc[s]      = o_rd_ins_valid[s];
    assign o_rob_alloc_port[s] = rd_win[s];

    // write insert, taken only with the queue's ready
    assign o_wr_ins_valid[s]   = |wr_cand[s];
    assign o_wr_ins[s]         = i_wr_req[wr_win[s]].req;
    assign o_wr_ins_data[s]    = i_wr_data[wr_win[s]];
    assign o_wr_ins_mask[s]    = i_wr_mask[wr_win[s]];
    assign wr_grant[s]         = o_wr_ins_valid[s] && i_wr_ins_ready[s];

    // A refused write still moves its class pointer, so the next cycle tries another port
    // while the refused one waits for its entry to reopen.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_last_r[s] <= '0;
        wr_last_r[s] <= '0;
      end else begin
        if (o_rd_ins_valid[s]) begin
          rd_last_r[s][rd_qos[rd_win[s]]] <= rd_win[s];
        end
        if (o_wr_ins_valid[s]) begin
          wr_last_r[s][wr_qos[wr_win[s]]] <= wr_win[s];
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
        o_rd_req_grant[rd_win[s]] = 1'b1;
      end
      if (wr_grant[s]) begin
        o_wr_req_grant[wr_win[s]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_SC-1:0][NUM_PORTS-1:0] rd_grant_vec;
  logic [NUM_SC-1:0][NUM_PORTS-1:0] wr_grant_vec;
  logic [NUM_SC-1:0]                rd_top_ok;
  logic [NUM_SC-1:0]                wr_top_ok;

  always_comb begin
    rd_grant_vec = '0;
    wr_grant_vec = '0;
    rd_top_ok    = '1;
    wr_top_ok    = '1;
    for (int s = 0; s < NUM_SC; s++) begin
      rd_grant_vec[s][rd_win[s]] = o_rd_ins_valid[s];
      wr_grant_vec[s][wr_win[s]] = wr_grant[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd_cand[s][p] && rd_qos[p] > rd_qos[rd_win[s]]) begin
          rd_top_ok[s] = 1'b0;
        end
        if (wr_cand[s][p] && wr_qos[p] > wr_qos[wr_win[s]]) begin
          wr_top_ok[s] = 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SC; s++) begin : g_assert_sc
    a_rd_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant_vec[s]))
    else $error("more than one read insert into a subchannel");
    a_wr_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant_vec[s]))
    else $error("more than one write insert into a subchannel");
    a_rd_winner :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_ins_valid[s] |-> rd_cand[s][rd_win[s]])
    else $error("read insert from a port that was not a candidate");
    a_wr_winner :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_wr_ins_valid[s] |-> wr_cand[s][wr_win[s]])
    else $error("write insert from a port that was not a candidate");
    a_rd_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_ins_valid[s] |-> i_rq_ready[s] && i_rob_slot_avail[s]
          && i_rob_quota_ok[o_rob_alloc_port[s]][s])
    else $error("read insert without queue room, slot or quota");
    a_rd_top :
    assert property (@(posedge clk) disable iff (!rst_n) o_rd_ins_valid[s] |-> rd_top_ok[s])
    else $error("read insert skipped a higher QoS class");
    a_wr_top :
    assert property (@(posedge clk) disable iff (!rst_n) o_wr_ins_valid[s] |-> wr_top_ok[s])
    else $error("write insert skipped a higher QoS class");
    a_rd_sc :
    assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_ins_valid[s] |-> i_rd_req[rd_win[s]].sc == 1'(s))
    else $error("read inserted into the wrong subchannel");
  end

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
