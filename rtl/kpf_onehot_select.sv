// AND-OR select of one entry by a one-hot mask, zero when the mask is empty.
module kpf_onehot_select #(
    parameter int unsigned COUNT = 2,
    parameter int unsigned WIDTH = 1
) (
    input  logic [COUNT-1:0]            mask_i,
    input  logic [COUNT-1:0][WIDTH-1:0] data_i,
    output logic [WIDTH-1:0]            data_o
);

  // The caller keeps the mask one-hot or empty, because two set bits would
  // OR their entries together.
  always_comb begin
    data_o = '0;
    for (int i = 0; i < COUNT; i++) begin
      data_o |= data_i[i] & {WIDTH{mask_i[i]}};
    end
  end

endmodule
