// APB4 master: setup and access phases, one transfer at a time
class tmc_tb_apb_driver;
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  tmc_tb_apb_op        queue        [$];
  tmc_tb_apb_op        current;
  apb_state_e          state;
  int                  transfers;
  int                  waited;

  // written CTRL value, seen by the env to follow the port enables
  bit           [31:0] ctrl_value;
  bit                  ctrl_written;

  // the transfer that completed in the cycle just observed
  tmc_tb_apb_op        finished;

  function new();
    state        = APB_IDLE;
    transfers    = 0;
    ctrl_value   = 32'h100;
    ctrl_written = 0;
    finished     = null;
  endfunction

  function void flush();
    queue.delete();
    state = APB_IDLE;
  endfunction

  function void observe(tb_dut_out_t o, longint cycle, bit deep_reset, bit in_reset);
    if (deep_reset && o.pready) tmc_tb_log::fail("APB PREADY high in reset");
    if (state == APB_ACCESS && !in_reset && !o.pready) begin
      waited++;
      if (waited > 1000)
        tmc_tb_log::fail($sformatf("APB transfer to %03h not completed in 1000 cycles", current.addr
                         ));
    end else waited = 0;
    finished = null;
    if (state != APB_ACCESS || in_reset || !o.pready) return;
    finished       = current;
    current.done   = 1;
    current.rdata  = o.prdata;
    current.slverr = o.pslverr;
    current.t_done = cycle;
    transfers++;
    if (current.write && !current.slverr && current.addr == 12'h004) begin
      for (int b = 0; b < 4; b++) if (current.strb[b]) ctrl_value[8*b+:8] = current.wdata[8*b+:8];
      ctrl_written = 1;
    end
    tmc_tb_log::debug($sformatf(
                      "APB %s %03h data %08h err %0d",
                      current.write ? "write" : "read",
                      current.addr,
                      current.write ? current.wdata : o.prdata,
                      o.pslverr
                      ));
    state = APB_IDLE;
  endfunction

  function void drive();
    case (state)
      APB_IDLE: begin
        if (queue.size() > 0) begin
          current = queue.pop_front();
          state   = APB_SETUP;
        end
      end
      APB_SETUP: state = APB_ACCESS;
      default:   ;
    endcase
  endfunction

  function void put(ref tb_dut_in_t i);
    i.psel    = state != APB_IDLE;
    i.penable = state == APB_ACCESS;
    i.pprot   = 3'b000;
    if (state != APB_IDLE) begin
      i.pwrite = current.write;
      i.paddr  = current.addr;
      i.pwdata = current.write ? current.wdata : 32'h0;
      i.pstrb  = current.write ? current.strb : 4'h0;
    end else begin
      i.pwrite = 0;
      i.paddr  = '0;
      i.pwdata = '0;
      i.pstrb  = '0;
    end
  endfunction
endclass
