// Simulation model of the ASAP7 fakeregfile_128x64 one-read one-write macro.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] waddr_in,
    input  logic [ 6:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

  // Words never written stay unknown.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // WRITE PORT
  // An unknown enable or address spoils what the write could have reached,
  // so that a write from unknown state is never mistaken for a clean one.
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (wmask_in[bit_index] === 1'b1) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end else if (wmask_in[bit_index] !== 1'b0) begin
          mem[waddr_in][bit_index] <= 1'bx;
        end
      end
    end else if (wen_in !== 1'b0 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= 'x;
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end
  end

  // READ PORT
  // Data leaves on the rising edge of rclk, as in the macro's timing arcs,
  // and holds while ren_in is low. A read of the word written at the same
  // edge, or that an unknown write address could reach, is unknown, because
  // the macro does not define it.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      if (wen_in !== 1'b0 && ($isunknown(waddr_in) || waddr_in === raddr_in)) begin
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_q <= 'x;
    end
  end

  assign rdata_out = rdata_q;

  // CHECKS
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && wen_in === 1'b1 && waddr_in === raddr_in) begin
      $error("%m: read and write of word %0d at the same edge", raddr_in);
    end
  end

endmodule
