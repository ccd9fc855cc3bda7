// Formal harness for the clip counters and the sticky overflow bits of the register file
`include "sec_defs.vh"

module sec_csr_regs_formal (
    input wire clk
);

  localparam PAIRS = `SEC_PAIRS;
  localparam IRQ_W = `SEC_IRQ_W;

  // Inputs are left open and so free in every cycle
  sec_csr_regs dut (.clk(clk));

  // Counters count clipped beats up to all ones, and a write clears them
  genvar p;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      wire cleared = dut.wr_valid && dut.wr_is_count && (dut.wr_index[1:0] == p) && (|dut.wr_be);
      wire clipped = dut.ing_valid && dut.ing_clip[p];
      wire [16:0] exact = {1'b0, dut.count_reg[p]} + clipped;
      wire [15:0] expected = exact[16] ? 16'hFFFF : exact[15:0];

      always @(*) if (!cleared) assert (dut.count_next[p] == expected);
    end
  endgenerate

  // A sticky overflow bit sets in the cycle after its event, and only then
  wire [5:0] overflow = {
    dut.ovf_timing, dut.ovf_slicer, dut.ovf_ffe, dut.ovf_fext, dut.ovf_cancel, dut.ovf_ingress
  };
  wire [IRQ_W-1:0] status = dut.irq_status_reg;
  wire [5:0] sticky = {
    status[`SEC_IRQ_OVF_TIMING],
    status[`SEC_IRQ_OVF_SLICER],
    status[`SEC_IRQ_OVF_FFE],
    status[`SEC_IRQ_OVF_FEXT],
    status[`SEC_IRQ_OVF_CANCEL],
    status[`SEC_IRQ_OVF_INGRESS]
  };

  reg checked = 1'b0;
  reg reset_last;
  reg [5:0] overflow_last;
  reg [5:0] sticky_last;

  always @(posedge clk) begin
    checked <= 1'b1;
    reset_last <= dut.reset;
    overflow_last <= overflow;
    sticky_last <= sticky;
  end

  always @(*)
    if (checked && !reset_last) begin
      assert ((sticky & overflow_last) == overflow_last);
      assert ((sticky & ~sticky_last & ~overflow_last) == 6'd0);
    end

endmodule
