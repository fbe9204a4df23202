// Flat-port harness of the soft-in soft-out line decoder at r = 7.
module kpf_pcd_siso_tb_r7
  import kpf_pcd_pkg::*;
#(
    localparam int unsigned CodeR = 7,
    localparam int unsigned N = 1 << CodeR,
    localparam int unsigned TagW = $bits(pcd_line_tag_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [TagW-1:0] tag_i,
    input logic [4*N-1:0] soft_i,  // position j in bits 4j + 3 : 4j
    input logic [5*N-1:0] ext_i,  // position j in bits 5j + 4 : 5j
    output logic [TagW-1:0] tag_o,
    output logic [5*N-1:0] ext_o,
    output logic [N-1:0] dec_o,
    output logic [CodeR:0] corrected_o
);

  pcd_line_tag_t line_tag_in;
  pcd_line_tag_t line_tag_out;
  logic [N-1:0][3:0] line_soft;
  logic [N-1:0][4:0] line_ext_in;
  logic [N-1:0][4:0] line_ext_out;

  assign line_tag_in = tag_i;
  assign line_soft = soft_i;
  assign line_ext_in = ext_i;
  assign tag_o = line_tag_out;
  assign ext_o = line_ext_out;

  kpf_pcd_siso #(
      .CODE_R(CodeR)
  ) u_siso (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tag_i      (line_tag_in),
      .soft_i     (line_soft),
      .ext_i      (line_ext_in),
      .tag_o      (line_tag_out),
      .ext_o      (line_ext_out),
      .dec_o      (dec_o),
      .corrected_o(corrected_o)
  );

endmodule
