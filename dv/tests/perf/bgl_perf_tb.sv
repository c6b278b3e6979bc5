// Path harness that streams samples from a file and logs symbols and acquisition events to a file.
module bgl_perf_tb
  import bgl_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  path_cfg_t cfg_i,
    input  logic      start_i,
    input  logic      trace_i,
    output logic      done_o
);

  // The samples come one per cycle from perf_samples.hex, one {im, re} word
  // per line, and every record goes to perf_log.txt as text. File access
  // keeps the Python side out of the per-cycle loop.
  localparam int unsigned TAIL_CYCLES = 400;

  logic        sample_valid;
  adc_sample_t sample;
  logic        started_q;
  logic        streaming_q;
  int          tail_q;
  int          cycle_q;
  int          samples_q;
  int          mf_index_q;
  int          sample_file;
  int          log_file;

  // The path reset is low from time 0, so no checker sees a clock edge on
  // the random start-up state before the bench has driven rst_ni.
  logic        path_rst_n = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_rst_n <= 1'b0;
    end else begin
      path_rst_n <= 1'b1;
    end
  end

  // one time-base tick per 64 cycles
  logic        tick;
  logic [31:0] tick_count_q;

  assign tick = (cycle_q % 64 == 63);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
    end else if (tick) begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  bgl_demod_path u_path (
      .clk_i                  (clk_i),
      .rst_ni                 (path_rst_n),
      .cfg_i                  (cfg_i),
      .stat_clear_i           (1'b0),
      .tick_i                 (tick),
      .tick_count_i           (tick_count_q),
      .sample_valid_i         (sample_valid),
      .sample_i               (sample),
      .path_dil_tok_valid_o   (),
      .path_dil_tok_o         (),
      .path_dil_symbol_o      (),
      .path_report_valid_o    (),
      .path_report_o          (),
      .path_stat_status_o     (),
      .path_stat_events_o     (),
      .regs_store_write_i     (1'b0),
      .regs_store_addr_i      ('0),
      .regs_store_wdata_i     ('0),
      .regs_store_wstrb_i     ('0),
      .regs_store_raddr_i     ('0),
      .path_regs_store_rdata_o()
  );

  // ---------------------------------------------------------------------------
  // SAMPLE STREAM
  // ---------------------------------------------------------------------------
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      streaming_q  <= 1'b0;
      sample_valid <= 1'b0;
      sample       <= '0;
      tail_q       <= 0;
      cycle_q      <= 0;
      samples_q    <= 0;
      mf_index_q   <= 0;
      done_o       <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (u_path.mf_valid) begin
        mf_index_q <= mf_index_q + 1;
      end
      if (start_i && !started_q) begin
        started_q   <= 1'b1;
        streaming_q <= 1'b1;
        sample_file = $fopen("perf_samples.hex", "r");
        log_file = $fopen("perf_log.txt", "w");
        if (sample_file == 0 || log_file == 0) begin
          $fatal(1, "bgl_perf_tb: cannot open the sample or log file");
        end
      end
      sample_valid <= 1'b0;
      if (streaming_q) begin
        logic [23:0] word;
        if ($fscanf(sample_file, "%h\n", word) == 1) begin
          sample_valid <= 1'b1;
          sample       <= adc_sample_t'(word);
          samples_q    <= samples_q + 1;
        end else begin
          streaming_q <= 1'b0;
          $fclose(sample_file);
        end
      end else if (started_q && !done_o) begin
        tail_q <= tail_q + 1;
        if (tail_q == TAIL_CYCLES) begin
          $fwrite(log_file, "M %0d %0d\n", u_path.stat_saturation_mask, u_path.stat_saturations);
          $fclose(log_file);
          done_o <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOG
  // ---------------------------------------------------------------------------
  // C: carrier recovery symbol, D: demapper symbol, E: acquisition state and
  // locks, S: search result, P: timing phase (trace only), I: interpolator
  // strobe and applied phase (trace only). Records start with the input
  // sample count, and E, S, P and I also carry the matched-filter sample
  // index of their cycle.
  logic [ 8:0] events_q;
  logic [ 8:0] events;
  logic [17:0] phase_q;

  assign events = {
    u_path.acq_stat_state,
    u_path.timing_acq_lock,
    u_path.crec_acq_lock,
    u_path.fs_acq_locked,
    u_path.acq_timing_gear,
    u_path.acq_crec_gear,
    u_path.acq_crec_reseed
  };

  always @(posedge clk_i) begin
    if (rst_ni && started_q && !done_o) begin
      if (u_path.crec_demap_valid) begin
        $fwrite(log_file, "C %0d %0d %0d %0d %0d %0d %0d %0d\n", samples_q,
                u_path.crec_demap_symbol.seq, u_path.crec_demap_symbol.phase,
                u_path.crec_demap_symbol.magnitude, u_path.crec_demap_symbol.section,
                u_path.crec_demap_symbol.modulation, u_path.crec_demap_symbol.unconfirmed,
                u_path.crec_demap_symbol.blocked);
      end
      if (u_path.demap_fs_valid) begin
        $fwrite(log_file, "D %0d %0d %0d %0d %0d %0d\n", samples_q, u_path.demap_fs_symbol.seq,
                u_path.demap_fs_symbol.bits, u_path.demap_fs_symbol.section,
                u_path.demap_fs_symbol.modulation, u_path.demap_fs_symbol.erased);
      end
      if (events != events_q) begin
        $fwrite(log_file, "E %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", samples_q, mf_index_q,
                u_path.acq_stat_state, u_path.timing_acq_lock, u_path.crec_acq_lock,
                u_path.fs_acq_locked, u_path.acq_timing_gear, u_path.acq_crec_gear,
                u_path.acq_crec_reseed);
      end
      if (u_path.search_acq_done) begin
        $fwrite(log_file, "S %0d %0d %0d %0d %0d\n", samples_q, mf_index_q,
                u_path.search_acq_found, u_path.search_acq_offset, u_path.acq_derot_fcw);
      end
      if (trace_i && u_path.timing_interp_phase != phase_q) begin
        $fwrite(log_file, "P %0d %0d %0d\n", samples_q, mf_index_q, u_path.timing_interp_phase);
      end
      if (trace_i && u_path.u_interpolator.emit) begin
        $fwrite(log_file, "I %0d %0d %0d\n", samples_q, mf_index_q,
                u_path.u_interpolator.applied_q);
      end
    end
    events_q <= events;
    phase_q  <= u_path.timing_interp_phase;
  end

endmodule
