// Section descriptor requests of frame sync, sent to carrier recovery in start order.
module bgl_frame_desc
  import bgl_pkg::*;
#(
    parameter int unsigned ROTATE_OFFSET  = 32,  // header descriptor start after the UW end
    parameter int unsigned PAYLOAD_OFFSET = 97,  // first payload symbol after the UW end
    parameter int unsigned DESC_LEAD      = 24   // movable descriptors start this far ahead
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  seq_t                newest_seq_i,
    input  logic                have_symbol_i,
    // requests, highest priority first
    input  logic                hunt_i,                // restart or back to hunting
    input  logic                accept_i,              // UW accepted
    input  seq_t                accept_anchor_i,       // its last symbol
    input  logic          [2:0] accept_rotation_i,
    input  logic                first_valid_i,         // first Golay word of the header
    input  logic                first_ok_i,
    input  mod_e                first_modulation_i,
    input  seq_t                anchor_i,              // UW end of the header being read
    input  logic                header_good_i,
    input  seq_t                next_uw_start_i,
    input  mod_e                header_modulation_i,
    input  logic                unknown_burst_i,       // burst of unknown modulation ahead
    // descriptors
    output logic                busy_o,                // a request waits or a start is ahead
    output logic                fs_crec_desc_valid_o,
    output section_desc_t       fs_crec_desc_o
);

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  section_desc_t new_request;
  logic          new_request_valid;
  logic          new_request_movable;

  always_comb begin
    new_request_valid = 1'b0;
    new_request_movable = 1'b1;
    new_request = '{
        start_seq: newest_seq_i,
        section: SEC_HUNT,
        modulation: MOD_BPSK,
        rotation: 3'd0,
        confirm: 1'b0
    };
    if (hunt_i) begin
      new_request_valid = 1'b1;
    end else if (accept_i) begin
      // rotation and M = 2 for the header, after the few symbols rotated in frame sync
      new_request_valid = 1'b1;
      new_request_movable = 1'b0;
      new_request = '{
          start_seq: accept_anchor_i + seq_t'(ROTATE_OFFSET),
          section: SEC_HEADER,
          modulation: MOD_BPSK,
          rotation: accept_rotation_i,
          confirm: 1'b0
      };
    end else if (first_valid_i) begin
      // Payload M from the first Golay word, MOD_RSVD when it is unknown. Confirm
      // here and not after the CRC, because the CRC ends one symbol before the
      // payload and carrier recovery handles the payload before frame sync.
      new_request_valid = 1'b1;
      new_request_movable = 1'b0;
      new_request = '{
          start_seq: anchor_i + seq_t'(PAYLOAD_OFFSET),
          section: SEC_PAYLOAD,
          modulation: first_ok_i ? first_modulation_i : MOD_RSVD,
          rotation: 3'd0,
          confirm: first_ok_i
      };
    end else if (header_good_i) begin
      // next UW with the payload's M
      new_request_valid = 1'b1;
      new_request = '{
          start_seq: next_uw_start_i,
          section: SEC_UW,
          modulation: header_modulation_i,
          rotation: 3'd0,
          confirm: 1'b0
      };
    end else if (unknown_burst_i) begin
      // Unknown modulation, so the payload runs with M = 8 and the lock
      // detector held up to the UW that is found. SEC_UW would keep the old M
      // in carrier recovery.
      new_request_valid = 1'b1;
      new_request = '{
          start_seq: newest_seq_i,
          section: SEC_PAYLOAD,
          modulation: MOD_RSVD,
          rotation: 3'd0,
          confirm: 1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // SEND
  // ---------------------------------------------------------------------------
  // A request waits until the newest symbol has reached the previous start,
  // so carrier recovery holds at most one descriptor ahead of its symbols.
  logic          request_valid_q;
  section_desc_t request_q;
  logic          request_movable_q;
  logic          last_start_valid_q;
  seq_t          last_start_q;
  logic          last_start_reached;
  logic          outstanding;
  seq_t          earliest_start;
  logic          send;

  assign last_start_reached = seq_reached(newest_seq_i, last_start_q);
  assign outstanding = last_start_valid_q && !last_start_reached;
  assign earliest_start = newest_seq_i + seq_t'(DESC_LEAD);
  assign send = request_valid_q && !outstanding && have_symbol_i;
  assign busy_o = request_valid_q || outstanding;

  // The last start is dropped once reached. Kept longer, the half-range
  // compare would flip after 32,768 symbols and hold every request back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q      <= 1'b0;
      last_start_valid_q   <= 1'b0;
      fs_crec_desc_valid_o <= 1'b0;
    end else begin
      fs_crec_desc_valid_o <= send;
      if (send) begin
        last_start_valid_q <= 1'b1;
        request_valid_q    <= 1'b0;
      end else if (!outstanding) begin
        last_start_valid_q <= 1'b0;
      end
      if (new_request_valid) begin
        request_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_request_valid) begin
      request_q         <= new_request;
      request_movable_q <= new_request_movable;
    end
    if (send) begin
      fs_crec_desc_o <= request_q;
      if (request_movable_q && !seq_reached(request_q.start_seq, earliest_start)) begin
        fs_crec_desc_o.start_seq <= earliest_start;
        last_start_q             <= earliest_start;
      end else begin
        last_start_q <= request_q.start_seq;
      end
    end
  end

endmodule
