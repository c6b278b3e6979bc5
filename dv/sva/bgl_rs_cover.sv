// Cover points of the RS decoder: code limits, outcomes and reset mid-codeword.
module bgl_rs_cover
  import bgl_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           cw_valid_i,
    input logic           cw_ready_o,
    input cw_beat_t       cw_i,
    input logic           out_valid_o,
    input logic           cw_done_o,
    input logic           cw_failed_o,
    input logic           cw_corrected_o,
    input logic     [7:0] cw_erasures_o
);

  default clocking @(posedge clk_i);
  endclocking

  logic first;

  assign first = cw_valid_i && cw_ready_o && cw_i.cw_first;

  // CODE LIMITS
  code_n_255 :
  cover property (disable iff (!rst_ni) first && cw_i.n == 8'd255);
  code_n_shortest :
  cover property (disable iff (!rst_ni) first && 9'(cw_i.n) == 9'(cw_i.p) + 9'd1);
  code_p_2 :
  cover property (disable iff (!rst_ni) first && cw_i.p == 6'd2);
  code_p_32 :
  cover property (disable iff (!rst_ni) first && cw_i.p == 6'd32);

  // OUTCOMES
  codeword_ok :
  cover property (disable iff (!rst_ni) cw_done_o && !cw_failed_o && !cw_corrected_o);
  codeword_corrected :
  cover property (disable iff (!rst_ni) cw_done_o && cw_corrected_o);
  codeword_failed :
  cover property (disable iff (!rst_ni) cw_done_o && cw_failed_o);
  codeword_erasures_decoded :
  cover property (disable iff (!rst_ni) cw_done_o && !cw_failed_o && cw_erasures_o != '0);

  // RESET
  reset_mid_codeword :
  cover property (!rst_ni && $past(rst_ni) && $past(cw_valid_i || out_valid_o));

endmodule

bind bgl_rs_decoder bgl_rs_cover u_rs_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cw_valid_i    (cw_valid_i),
    .cw_ready_o    (cw_ready_o),
    .cw_i          (cw_i),
    .out_valid_o   (out_valid_o),
    .cw_done_o     (cw_done_o),
    .cw_failed_o   (cw_failed_o),
    .cw_corrected_o(cw_corrected_o),
    .cw_erasures_o (cw_erasures_o)
);
