// Park of the init sequencer as the DRAM reset pins and the APB writes show it
class tmc_tb_seq_park;
  tmc_tb_phy_model       phys           [$];
  bit                    parked;
  bit                    pending;
  bit              [1:0] dram_reset_bits;
  bit              [1:0] pins_low;

  function new(tmc_tb_phy_model phys[$]);
    this.phys = phys;
    restart();
  endfunction

  function void restart();
    parked          = 1;
    pending         = 0;
    dram_reset_bits = '0;
    pins_low        = '1;
  endfunction

  // A write that clears a DRAM_RESET bit outside the park starts the quiesce, which parks the
  // sequencer in the cycle in which the pins of the cleared bits fall. A cold_start written in
  // cycle w while parked with both bits set is taken and ends the park after cycle w + 1.
  function void observe(tb_dut_out_t o, tmc_tb_apb_op op, longint cycle);
    bit [1:0] low = ~o.dram_reset_n;
    bit [1:0] fell = low & ~pins_low;
    pins_low = low;

    if (pending && fell != 0) begin
      if ((fell | dram_reset_bits) != 2'b11)
        tmc_tb_log::fail($sformatf(
                         "DRAM reset pins fell as %b with DRAM_RESET at %b, not together at the park",
                         fell, dram_reset_bits));
      pending = 0;
      parked  = 1;
      tmc_tb_log::info($sformatf("sequencer parked in cycle %0d", cycle));
      foreach (phys[i]) phys[i].park(cycle);
    end

    if (op == null || !op.write || op.slverr || !op.strb[0]) return;
    if (op.addr == DRAM_RESET_OFFSET) begin
      dram_reset_bits = op.wdata[1:0];
      if (!parked && dram_reset_bits != 2'b11) pending = 1;
    end
    if (op.addr != SEQ_CMD_OFFSET || !op.wdata[SEQ_CMD_COLD_START_LSB]) return;

    // With both bits set again before any pin fell, the park is not seen at the ports, and
    // neither is whether this pulse came before or after it.
    if (pending && dram_reset_bits == 2'b11)
      tmc_tb_log::fail("cold_start after a DRAM reset whose park no pin showed");
    if (parked && dram_reset_bits == 2'b11) begin
      parked = 0;
      tmc_tb_log::info($sformatf("cold_start taken in cycle %0d, refresh counts from %0d", cycle,
                                 cycle + 2));
      foreach (phys[i]) phys[i].unpark(cycle + 2);
    end
  endfunction
endclass
