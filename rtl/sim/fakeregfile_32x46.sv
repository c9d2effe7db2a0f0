// Simulation model of the ASAP7 fakeregfile_32x46 macro: 1R1W, read data registered on rclk
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);

  logic [45:0] mem_r[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The macro does not define a read of the address being written, so we return X for it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem_r[raddr_in];
      end
    end
  end

endmodule
