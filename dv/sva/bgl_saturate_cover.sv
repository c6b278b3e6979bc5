// Cover points of the saturation sites of one unit's flag bits.
module bgl_saturate_cover #(
    parameter logic [3:0] SITES = 4'b1111,  // flag bits that have a site
    // Each unit passes its own group of PATH_SAT_MASK. Without it, the coverage data merge the points
    // of all units whose SITES are equal into one point per flag bit.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned UNIT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] saturate_i
);

  // Points count from the first reset on, because the simulator can see a clock edge on its
  // random initial state before the testbench drives rst_ni.
  logic armed;
  initial armed = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !armed);

  if (SITES[0]) begin : g_site0
    site0 :
    cover property (saturate_i[0]);
  end
  if (SITES[1]) begin : g_site1
    site1 :
    cover property (saturate_i[1]);
  end
  if (SITES[2]) begin : g_site2
    site2 :
    cover property (saturate_i[2]);
  end
  if (SITES[3]) begin : g_site3
    site3 :
    cover property (saturate_i[3]);
  end

endmodule

// PATH_SAT_MASK bits that are never set have no cover point
bind bgl_ingest bgl_saturate_cover #(
    .SITES(4'b1111),
    .UNIT (0)
) u_ingest_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_derotator bgl_saturate_cover #(
    .SITES(4'b0111),
    .UNIT (1)
) u_derotator_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_matched_filter bgl_saturate_cover #(
    .SITES(4'b0011),
    .UNIT (2)
) u_matched_filter_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_freq_search bgl_saturate_cover #(
    .SITES(4'b1111),
    .UNIT (3)
) u_freq_search_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_timing_est bgl_saturate_cover #(
    .SITES(4'b1101),
    .UNIT (4)
) u_timing_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_interpolator bgl_saturate_cover #(
    .SITES(4'b0011),
    .UNIT (5)
) u_interpolator_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_carrier_rec bgl_saturate_cover #(
    .SITES(4'b1111),
    .UNIT (6)
) u_carrier_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);

bind bgl_demapper bgl_saturate_cover #(
    .SITES(4'b1111),
    .UNIT (7)
) u_demapper_saturate_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .saturate_i(saturate_o)
);
