// Test plan cover points, bound into the RTL of coverage builds

// Several small cover modules share this file, one per bind target
/* verilator lint_off DECLFILENAME */

`include "sec_defs.vh"

// Rates, pair skew and constellations
module sec_cover_top (
    input logic                              clk,
    input logic                              reset,
    input logic                              cfg_rate,
    input logic [`SEC_PAIRS*`SEC_BULK_W-1:0] cfg_bulk,
    input logic                              m_decision_valid,
    input logic                              dec_valid,
    input logic                              slice_pam2
);

  logic [`SEC_PAIRS-1:0] latest;

  // Pair p is the only latest pair when its bulk setting is below the others
  always_comb begin
    for (int p = 0; p < `SEC_PAIRS; p++) begin
      latest[p] = 1'b1;
      for (int q = 0; q < `SEC_PAIRS; q++)
        if (q != p && cfg_bulk[p*`SEC_BULK_W+:`SEC_BULK_W] >= cfg_bulk[q*`SEC_BULK_W+:`SEC_BULK_W])
          latest[p] = 1'b0;
    end
  end

  // Rates and constellations
  rate_400 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && !cfg_rate);
  rate_200 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && cfg_rate);
  pam2 :
  cover property (@(posedge clk) disable iff (reset) dec_valid && slice_pam2);
  pam16 :
  cover property (@(posedge clk) disable iff (reset) dec_valid && !slice_pam2);

  // Bulk delay skew
  latest_pair_0 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && latest[0]);
  latest_pair_1 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && latest[1]);
  latest_pair_2 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && latest[2]);
  latest_pair_3 :
  cover property (@(posedge clk) disable iff (reset) m_decision_valid && latest[3]);

endmodule

// Swaps, read errors and a reset request during a swap
module sec_cover_csr (
    input logic       clk,
    input logic       reset,
    input logic       reset_req,
    input logic       swap_mark,
    input logic [1:0] swap_class,
    input logic       swap_pending,
    input logic       s_mm_readdatavalid,
    input logic [1:0] s_mm_response
);

  logic reset_req_reg;

  always_ff @(posedge clk) reset_req_reg <= reset_req;

  // Swaps
  swap_class_1 :
  cover property (@(posedge clk) disable iff (reset) swap_mark && swap_class == 2'd1);
  swap_class_2 :
  cover property (@(posedge clk) disable iff (reset) swap_mark && swap_class == 2'd2);
  swap_class_3 :
  cover property (@(posedge clk) disable iff (reset) swap_mark && swap_class == 2'd3);

  // Reset request and read errors
  reset_req_swap :
  cover property (@(posedge clk) disable iff (reset) reset_req && !reset_req_reg && swap_pending);
  slverr_read :
  cover property (@(posedge clk) disable iff (reset)
      s_mm_readdatavalid && s_mm_response == 2'b10);

endmodule

// Bursts, pending reads and the allowance
module sec_cover_csr_mm (
    input logic                       clk,
    input logic                       reset,
    input logic                       reset_req,
    input logic                       take_read,
    input logic                       take_write,
    input logic                       first_beat,
    input logic [`SEC_MM_BURST_W-1:0] count,
    input logic                       waitrequest_reg,
    input logic [                1:0] used_reg,
    input logic [                2:0] pending_reg,
    input logic                       burst_open_reg
);

  logic reset_req_reg;

  always_ff @(posedge clk) reset_req_reg <= reset_req;

  // Burst lengths
  read_burst_1 :
  cover property (@(posedge clk) disable iff (reset) take_read && count == 1);
  read_burst_2 :
  cover property (@(posedge clk) disable iff (reset) take_read && count == 2);
  read_burst_127 :
  cover property (@(posedge clk) disable iff (reset) take_read && count == 127);
  read_burst_128 :
  cover property (@(posedge clk) disable iff (reset) take_read && count == 128);
  write_burst_1 :
  cover property (@(posedge clk) disable iff (reset) take_write && first_beat && count == 1);
  write_burst_2 :
  cover property (@(posedge clk) disable iff (reset) take_write && first_beat && count == 2);
  write_burst_127 :
  cover property (@(posedge clk) disable iff (reset) take_write && first_beat && count == 127);
  write_burst_128 :
  cover property (@(posedge clk) disable iff (reset) take_write && first_beat && count == 128);

  // Pending reads under the allowance
  reads_pending_allowance :
  cover property (@(posedge clk) disable iff (reset)
      waitrequest_reg && used_reg == 2'd`SEC_MM_ALLOWANCE && pending_reg >= 3'd4);

  // Reset request
  reset_req_write_burst :
  cover property (@(posedge clk) disable iff (reset) reset_req && !reset_req_reg && burst_open_reg);
  reset_req_pending_reads :
  cover property (@(posedge clk) disable iff (reset)
      reset_req && !reset_req_reg && pending_reg != 3'd0);

endmodule

// SLAVEERROR on write beats
module sec_cover_csr_cmd (
    input logic clk,
    input logic reset,
    input logic cmd2_valid,
    input logic cmd2_drain,
    input logic cmd2_locked,
    input logic cmd2_is_reg,
    input logic cmd2_is_live,
    input logic cmd2_is_shadow,
    input logic cmd2_mapped,
    input logic reg_wr_error
);

  logic beat;

  assign beat = cmd2_valid && !cmd2_drain;

  slverr_write_register :
  cover property (@(posedge clk) disable iff (reset) beat && cmd2_is_reg && reg_wr_error);
  slverr_write_unmapped :
  cover property (@(posedge clk) disable iff (reset)
      beat && !cmd2_is_reg && !cmd2_is_live && !cmd2_mapped);
  slverr_write_live :
  cover property (@(posedge clk) disable iff (reset) beat && cmd2_is_live);
  slverr_write_swap_pending :
  cover property (@(posedge clk) disable iff (reset)
      beat && cmd2_is_shadow && cmd2_mapped && cmd2_locked);
  slverr_drain :
  cover property (@(posedge clk) disable iff (reset) cmd2_valid && cmd2_drain);

endmodule

// SLAVEERROR on commands
module sec_cover_csr_ctl (
    input logic       clk,
    input logic       reset,
    input logic       probe_valid,
    input logic       several,
    input logic       field_swap,
    input logic [1:0] field_class,
    input logic       swap_refused,
    input logic       capture_refused
);

  slverr_cmd_several :
  cover property (@(posedge clk) disable iff (reset) probe_valid && several);
  slverr_swap_class_0 :
  cover property (@(posedge clk) disable iff (reset)
      probe_valid && !several && field_swap && field_class == 2'd0);
  slverr_swap_busy :
  cover property (@(posedge clk) disable iff (reset)
      probe_valid && !several && swap_refused && field_class != 2'd0);
  slverr_capture_busy :
  cover property (@(posedge clk) disable iff (reset) probe_valid && !several && capture_refused);

endmodule

// FEXT updates per aggressor slot
module sec_cover_fext (
    input logic                  clk,
    input logic                  reset,
    input logic [`SEC_PATHS-1:0] grp_wr_en
);

  logic [2:0] slot_written;

  always_comb begin
    slot_written = 3'b000;
    for (int path = 0; path < `SEC_PATHS; path++) slot_written[path%3] |= grp_wr_en[path];
  end

  aggressor_slot_0 :
  cover property (@(posedge clk) disable iff (reset) slot_written[0]);
  aggressor_slot_1 :
  cover property (@(posedge clk) disable iff (reset) slot_written[1]);
  aggressor_slot_2 :
  cover property (@(posedge clk) disable iff (reset) slot_written[2]);

endmodule

// Saturation of trim
module sec_cover_ingress (
    input logic clk,
    input logic reset,
    input logic ovf_ingress
);

  sat_trim :
  cover property (@(posedge clk) disable iff (reset) ovf_ingress);

endmodule

// Saturation of residual and FFE output
module sec_cover_ffe (
    input logic                  clk,
    input logic                  reset,
    input logic                  res_sat_reg,
    input logic [`SEC_PAIRS-1:0] out_sat
);

  sat_residual :
  cover property (@(posedge clk) disable iff (reset) res_sat_reg);
  sat_ffe_output :
  cover property (@(posedge clk) disable iff (reset) |out_sat);

endmodule

// Saturation of the soft value
module sec_cover_lane (
    input logic clk,
    input logic reset,
    input logic decide,
    input logic soft_clip
);

  // The clip flags belong to the decision taken in the previous cycle
  logic decided_reg;

  always_ff @(posedge clk) decided_reg <= decide && !reset;

  sat_soft :
  cover property (@(posedge clk) disable iff (reset) decided_reg && soft_clip);

endmodule

bind sec_top sec_cover_top u_cover_top (
    .clk             (clk),
    .reset           (reset),
    .cfg_rate        (cfg_rate),
    .cfg_bulk        (cfg_bulk),
    .m_decision_valid(m_decision_valid),
    .dec_valid       (dec_valid),
    .slice_pam2      (slice_pam2)
);

bind sec_csr sec_cover_csr u_cover_csr (
    .clk               (clk),
    .reset             (reset),
    .reset_req         (reset_req),
    .swap_mark         (swap_mark),
    .swap_class        (swap_class),
    .swap_pending      (swap_pending),
    .s_mm_readdatavalid(s_mm_readdatavalid),
    .s_mm_response     (s_mm_response)
);

bind sec_csr_mm sec_cover_csr_mm u_cover_csr_mm (
    .clk            (clk),
    .reset          (reset),
    .reset_req      (reset_req),
    .take_read      (take_read),
    .take_write     (take_write),
    .first_beat     (first_beat),
    .count          (count),
    .waitrequest_reg(waitrequest_reg),
    .used_reg       (used_reg),
    .pending_reg    (pending_reg),
    .burst_open_reg (burst_open_reg)
);

bind sec_csr_cmd sec_cover_csr_cmd u_cover_csr_cmd (
    .clk           (clk),
    .reset         (reset),
    .cmd2_valid    (cmd2_valid),
    .cmd2_drain    (cmd2_drain),
    .cmd2_locked   (cmd2_locked),
    .cmd2_is_reg   (cmd2_is_reg),
    .cmd2_is_live  (cmd2_is_live),
    .cmd2_is_shadow(cmd2_is_shadow),
    .cmd2_mapped   (cmd2_mapped),
    .reg_wr_error  (reg_wr_error)
);

bind sec_csr_ctl sec_cover_csr_ctl u_cover_csr_ctl (
    .clk            (clk),
    .reset          (reset),
    .probe_valid    (probe_valid),
    .several        (several),
    .field_swap     (field_swap),
    .field_class    (field_class),
    .swap_refused   (swap_refused),
    .capture_refused(capture_refused)
);

bind sec_fext sec_cover_fext u_cover_fext (
    .clk      (clk),
    .reset    (reset),
    .grp_wr_en(grp_wr_en)
);

bind sec_ingress sec_cover_ingress u_cover_ingress (
    .clk        (clk),
    .reset      (reset),
    .ovf_ingress(ovf_ingress)
);

bind sec_ffe sec_cover_ffe u_cover_ffe (
    .clk        (clk),
    .reset      (reset),
    .res_sat_reg(res_sat_reg),
    .out_sat    (out_sat)
);

bind sec_slicer_lane sec_cover_lane u_cover_lane (
    .clk       (clk),
    .reset     (reset),
    .decide    (decide),
    .soft_clip(soft_clip)
);

bind sec_slicer_modulo sec_cover_lane u_cover_modulo (
    .clk       (clk),
    .reset     (reset),
    .decide    (decide),
    .soft_clip(soft_clip)
);
