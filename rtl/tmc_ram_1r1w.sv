// 1R1W RAM wrapper, read data registered one cycle after the read address
module tmc_ram_1r1w #(
  parameter int WIDTH      = 64,
  parameter int DEPTH      = 128,
`ifdef TMC_SYNTH_MACROS
  parameter bit USE_MACROS = 1'b1
`else
  parameter bit USE_MACROS = 1'b0
`endif
) (
  input  logic                     clk,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [        WIDTH-1:0] i_wdata,
  input  logic                     i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [        WIDTH-1:0] o_rdata
);

  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MID_DEPTH = 64;
  localparam int MID_WIDTH = 64;
  localparam int MID_COLS = (WIDTH + MID_WIDTH - 1) / MID_WIDTH;
  localparam int RF_DEPTH = 32;
  localparam int RF_WIDTH = 46;
  localparam int RF_COLS = (WIDTH + RF_WIDTH - 1) / RF_WIDTH;

  if (USE_MACROS && (DEPTH == MACRO_DEPTH)) begin : g_macro
    // the last column is padded
    logic [MACRO_COLS*MACRO_WIDTH-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_COLS*MACRO_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = (MACRO_COLS * MACRO_WIDTH)'(i_wdata);
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar m = 0; m < MACRO_COLS; m++) begin : g_col
      fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(rdata_pad[m*MACRO_WIDTH+:MACRO_WIDTH]),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (wdata_pad[m*MACRO_WIDTH+:MACRO_WIDTH]),
        .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end
  end else if (USE_MACROS && (DEPTH == MID_DEPTH)) begin : g_mid
    // 64-entry tables, with the last column padded
    logic [MID_COLS*MID_WIDTH-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MID_COLS*MID_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = (MID_COLS * MID_WIDTH)'(i_wdata);
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar m = 0; m < MID_COLS; m++) begin : g_col
      fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(rdata_pad[m*MID_WIDTH+:MID_WIDTH]),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (wdata_pad[m*MID_WIDTH+:MID_WIDTH]),
        .wmask_in ({MID_WIDTH{1'b1}})
      );
    end
  end else if (USE_MACROS && (DEPTH <= RF_DEPTH)) begin : g_regfile
    // Small tables go into 32-entry macros, with the address and the last column padded.
    logic [RF_COLS*RF_WIDTH-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RF_COLS*RF_WIDTH-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_pad = (RF_COLS * RF_WIDTH)'(i_wdata);
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar m = 0; m < RF_COLS; m++) begin : g_col
      fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (i_re),
        .raddr_in (5'(i_raddr)),
        .rdata_out(rdata_pad[m*RF_WIDTH+:RF_WIDTH]),
        .wen_in   (i_we),
        .waddr_in (5'(i_waddr)),
        .wdata_in (wdata_pad[m*RF_WIDTH+:RF_WIDTH]),
        .wmask_in ({RF_WIDTH{1'b1}})
      );
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // a read and a write of one address in one cycle return undefined data from the macro
  a_no_collision :
  assert property (@(posedge clk) !(i_we && i_re && (i_waddr == i_raddr)))
  else $error("read and write of one address in one cycle");

  a_addr_range :
  assert property (@(posedge clk)
    (!i_we || (32'(i_waddr) < DEPTH)) && (!i_re || (32'(i_raddr) < DEPTH)))
  else $error("address beyond the RAM depth");
`endif

endmodule
