// APB4 completer with one wait state and a registered read path over banks of registers.
module kpf_apb_completer #(
    parameter int unsigned NUM_BANKS = 1,  // read banks, each giving the addressed word
    localparam int unsigned BANK_IDX_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic [ NUM_BANKS-1:0][31:0] bank_word_i,      // addressed word of every bank
    input  logic [BANK_IDX_W-1:0]       bank_i,           // bank of paddr
    input  logic                        mapped_i,         // paddr holds a register
    input  logic                        write_refused_i,  // write answered with PSLVERR
    output logic                        first_access_o,
    output logic                        complete_o,
    output logic                        write_o,
    output logic                        read_o,
    output logic                        pready_o,
    output logic [          31:0]       prdata_o,
    output logic                        pslverr_o
);

  `include "kpf_assert.svh"

  // APB PHASES
  logic access_q;  // second access cycle, pready high

  assign first_access_o = psel_i && penable_i && !access_q;
  assign complete_o = psel_i && penable_i && access_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
    end else begin
      access_q <= first_access_o;
    end
  end

  assign pready_o = access_q;
  assign write_o  = complete_o && pwrite_i && !write_refused_i;
  assign read_o   = first_access_o && !pwrite_i && mapped_i;

  // A transfer held over from reset has its first access cycle at the edge
  // that leaves reset, so the wait-state check starts one cycle later.
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // READ PIPELINE
  // The first stage takes the word of every bank at the edge that ends the
  // first access cycle, the same edge that clears a counter. The second
  // stage picks the bank while pready is high.
  logic [NUM_BANKS-1:0][31:0] bank_word_q;
  logic [BANK_IDX_W-1:0] bank_q;
  logic error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_word_q <= '0;
      bank_q <= '0;
      error_q <= 1'b0;
    end else if (first_access_o) begin
      bank_word_q <= bank_word_i;
      bank_q <= bank_i;
      error_q <= !mapped_i;
    end
  end

  // An unmapped word reads as zero whatever its bank number, because error_q
  // is set for it.
  always_comb begin
    prdata_o = '0;
    if (access_q && !pwrite_i && !error_q) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_q == BANK_IDX_W'(bank)) begin
          prdata_o = bank_word_q[bank];
        end
      end
    end
  end

  assign pslverr_o = access_q && (pwrite_i ? write_refused_i : error_q);

  // CHECKS
  `KPF_ASSERT(a_penable_after_setup, (psel_i && !penable_i) |=> (!psel_i || penable_i))
  `KPF_ASSERT(a_one_wait_state, (first_access_o && out_of_reset_q) |=> (pready_o || !psel_i))
  // Only the decoded address reaches this module. The register blocks check
  // paddr itself.
  `KPF_ASSERT(a_stable_address, complete_o |-> $stable({bank_i, mapped_i}))

endmodule
