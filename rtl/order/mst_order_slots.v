// Slot ends, beat decode and slot next state for one outcome of the late answers.
module mst_order_slots (
    // SLOT REGISTERS
    input wire [ 7:0] state,         // slot i in bits 2i+1:2i
    input wire [23:0] session,       // slot i in bits 6i+5:6i
    input wire [15:0] fld_en,        // slot i in bits 4i+3:4i
    input wire [15:0] present,       // slot i in bits 4i+3:4i
    input wire [ 3:0] committed,
    input wire [ 3:0] wnd_wait,
    input wire [ 3:0] blocked_sent,
    input wire [ 3:0] wnd_update,
    input wire [ 3:0] kill,
    input wire [15:0] kill_code,     // slot i in bits 4i+3:4i
    input wire [ 7:0] credit,        // slot i in bits 2i+1:2i
    input wire [ 3:0] arm_commit,
    input wire [ 3:0] arm_abort,

    // ARM RESOLUTION
    input wire [3:0] tpl_meta_fld_en,
    input wire       arm_ok,
    input wire [3:0] arm_code,
    input wire [1:0] arm_blocks,

    // SESSION RESET AND PATCHER
    input wire       eng_reset_stb,
    input wire [5:0] eng_reset_session,
    input wire [3:0] pt_rc_fail,
    input wire       pt_done_valid,
    input wire [1:0] pt_done_tag,
    input wire       pt_done_good,
    input wire [3:0] pt_done_code,

    // BEAT
    input wire       beat_field,
    input wire       beat_ctrl,
    input wire       beat_arm_new,
    input wire [1:0] tag,
    input wire [1:0] field,
    input wire       commit,
    input wire       abort,

    // START CHECK OUTCOME
    input wire       candidate_any,
    input wire [1:0] candidate_tag,
    input wire       start_turn,
    input wire       window_ok,
    input wire       blocked_now,
    input wire       late_at_start,  // the candidate finds a field due before its start edge

    // NEXT STATE
    output reg  [ 7:0] state_next,         // slot i in bits 2i+1:2i
    output reg  [15:0] present_next,       // slot i in bits 4i+3:4i
    output reg  [ 3:0] committed_next,
    output reg  [ 3:0] wnd_wait_next,
    output reg  [ 3:0] blocked_sent_next,
    output reg  [ 3:0] kill_next,
    output reg  [15:0] kill_code_next,     // slot i in bits 4i+3:4i
    output reg  [ 3:0] final_valid,
    output reg  [15:0] final_code,         // slot i in bits 4i+3:4i
    output reg  [ 3:0] release_sum,
    output reg         arm_event,
    output wire        start_now,
    output wire        field_ok,
    output wire        beat_protocol,
    output wire        beat_commit
);

  `include "mst_defs.vh"

  localparam integer SLOTS = MST_SLOTS;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_ARMING = 2'd1;
  localparam [1:0] SLOT_OPEN = 2'd2;
  localparam [1:0] SLOT_ACTIVE = 2'd3;

  integer i;

  // SLOT FIELDS
  reg [1:0] slot_state[0:SLOTS-1];
  reg [MST_SESSION_W-1:0] slot_session[0:SLOTS-1];
  reg [3:0] slot_fld_en[0:SLOTS-1];
  reg [3:0] slot_present[0:SLOTS-1];
  reg [3:0] slot_kill_code[0:SLOTS-1];
  reg [1:0] slot_credit[0:SLOTS-1];
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_state[i] = state[i*2+:2];
      slot_session[i] = session[i*MST_SESSION_W+:MST_SESSION_W];
      slot_fld_en[i] = fld_en[i*MST_FIELDS+:MST_FIELDS];
      slot_present[i] = present[i*MST_FIELDS+:MST_FIELDS];
      slot_kill_code[i] = kill_code[i*MST_STATUS_W+:MST_STATUS_W];
      slot_credit[i] = credit[i*2+:2];
    end
  end

  // LIVE SLOT VIEW FOR THE BEAT
  // A beat for a slot that resolves or ends on this edge sees the slot as it will be after it.
  reg [SLOTS-1:0] end_internal;
  reg [3:0] end_internal_code[0:SLOTS-1];
  reg [SLOTS-1:0] live_for_beat;
  reg [SLOTS-1:0] abort_absorbed;
  reg abort_if_live;
  reg [3:0] fld_en_eff[0:SLOTS-1];
  reg [3:0] present_eff[0:SLOTS-1];
  reg [SLOTS-1:0] committed_eff;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      end_internal[i] = 1'b0;
      end_internal_code[i] = MST_ST_SENT;
      fld_en_eff[i] = slot_fld_en[i];
      present_eff[i] = slot_present[i];
      committed_eff[i] = committed[i];
      case (slot_state[i])
        SLOT_ARMING: begin
          fld_en_eff[i] = tpl_meta_fld_en;
          present_eff[i] = 4'd0;
          committed_eff[i] = arm_commit[i];
          if (!arm_ok) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = arm_code;
          end else if (arm_abort[i]) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = MST_ST_ABORTED;
          end else if (arm_commit[i] && tpl_meta_fld_en != 4'd0) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = MST_ST_LATE_MISS;
          end
        end
        SLOT_OPEN: begin
          if (eng_reset_stb && eng_reset_session == slot_session[i]) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = MST_ST_SESS_RESET;
          end else if (pt_rc_fail[i]) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = MST_ST_RANGE;
          end else if (late_at_start && candidate_tag == i[1:0]) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = MST_ST_LATE_MISS;
          end
        end
        SLOT_ACTIVE: begin
          if (pt_done_valid && pt_done_tag == i[1:0]) begin
            end_internal[i] = 1'b1;
            end_internal_code[i] = pt_done_good ? MST_ST_SENT :
                kill[i] ? slot_kill_code[i] : pt_done_code;
          end
        end
        default: ;
      endcase
    end

    // A strategy abort on the edge where the order ends for another cause takes its place, so
    // the beat is not refused. An end already caused by an earlier kill keeps its code.
    abort_if_live = abort && (beat_ctrl || (beat_field && fld_en_eff[tag][field] &&
        !present_eff[tag][field] && !committed_eff[tag]));
    for (i = 0; i < SLOTS; i = i + 1) begin
      abort_absorbed[i] = end_internal[i] && tag == i[1:0] && abort_if_live && !kill[i] &&
          (slot_state[i] == SLOT_OPEN || (slot_state[i] == SLOT_ACTIVE && !pt_done_good));
      if (abort_absorbed[i]) end_internal_code[i] = MST_ST_ABORTED;
      live_for_beat[i] = slot_state[i] != SLOT_FREE && (!end_internal[i] || abort_absorbed[i]);
    end
  end

  // BEAT DECODE
  wire tag_live = live_for_beat[tag];
  wire field_known = fld_en_eff[tag][field];
  wire field_dup = present_eff[tag][field];
  assign field_ok = beat_field && tag_live && field_known && !field_dup && !committed_eff[tag];
  assign beat_protocol = (beat_field && !field_ok) || (beat_ctrl && !tag_live) ||
      (beat_ctrl && tag_live && commit && !abort && committed_eff[tag]);
  wire beat_flags = (beat_field || beat_ctrl) && tag_live && !beat_protocol;
  wire beat_abort = beat_flags && abort;
  assign beat_commit = beat_flags && commit && !abort;
  wire [3:0] present_with_beat = present_eff[tag] | (field_ok ? (4'b0001 << field) : 4'b0000);
  wire commit_missing = beat_commit && present_with_beat != fld_en_eff[tag];

  wire candidate_hit = (beat_abort || commit_missing) && tag == candidate_tag;
  assign start_now = start_turn && !candidate_hit && !late_at_start;

  // SLOT NEXT STATE
  reg [1:0] next_state;
  reg [SLOTS-1:0] final_release;
  reg [3:0] next_code;
  always @(*) begin
    release_sum = 4'd0;
    arm_event   = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      next_state = slot_state[i];
      present_next[i*MST_FIELDS+:MST_FIELDS] = slot_present[i];
      committed_next[i] = committed[i];
      wnd_wait_next[i] = wnd_wait[i];
      kill_next[i] = kill[i];
      kill_code_next[i*MST_STATUS_W+:MST_STATUS_W] = slot_kill_code[i];
      final_valid[i] = end_internal[i];
      next_code = end_internal_code[i];
      final_release[i] = 1'b0;

      // Arm resolution
      if (slot_state[i] == SLOT_ARMING && arm_ok) begin
        next_state = SLOT_OPEN;
        present_next[i*MST_FIELDS+:MST_FIELDS] = 4'd0;
        committed_next[i] = 1'b0;
        wnd_wait_next[i] = 1'b0;
        kill_next[i] = 1'b0;
        arm_event = 1'b1;
        if (arm_commit[i]) committed_next[i] = 1'b1;
      end

      // Beat for a live slot
      if (tag == i[1:0] && live_for_beat[i] && !final_valid[i]) begin
        if (field_ok) present_next[i*MST_FIELDS+:MST_FIELDS] = present_with_beat;
        if (beat_abort || commit_missing) begin
          if (slot_state[i] == SLOT_ACTIVE) begin
            kill_next[i] = 1'b1;
            kill_code_next[i*MST_STATUS_W+:MST_STATUS_W] =
                beat_abort ? MST_ST_ABORTED : MST_ST_LATE_MISS;
          end else begin
            final_valid[i] = 1'b1;
            next_code = beat_abort ? MST_ST_ABORTED : MST_ST_LATE_MISS;
          end
        end else if (beat_commit) begin
          committed_next[i] = 1'b1;
        end
      end

      // Range failure of a started frame whose words have not reached the patch point yet
      if (slot_state[i] == SLOT_ACTIVE && !end_internal[i] && pt_rc_fail[i] && !kill[i] &&
          !(tag == i[1:0] && beat_abort)) begin
        kill_next[i] = 1'b1;
        kill_code_next[i*MST_STATUS_W+:MST_STATUS_W] = MST_ST_RANGE;
      end

      // Session reset of a frame on the wire
      if (slot_state[i] == SLOT_ACTIVE && !end_internal[i] && eng_reset_stb &&
          eng_reset_session == slot_session[i] && !kill[i]) begin
        kill_next[i] = 1'b1;
        kill_code_next[i*MST_STATUS_W+:MST_STATUS_W] = MST_ST_SESS_RESET;
      end

      // Start and window fallback
      if (candidate_any && candidate_tag == i[1:0]) begin
        if (start_now) begin
          next_state = SLOT_ACTIVE;
        end else if (!window_ok) begin
          wnd_wait_next[i] = 1'b1;
        end
      end

      if (final_valid[i]) begin
        next_state = SLOT_FREE;
        wnd_wait_next[i] = 1'b0;
        kill_next[i] = 1'b0;
        final_release[i] = next_code != MST_ST_SENT && (slot_state[i] != SLOT_ARMING || arm_ok);
      end

      if (final_release[i]) begin
        release_sum = release_sum + {2'b00, (slot_state[i] == SLOT_ARMING) ? arm_blocks : slot_credit[i]};
      end

      if (beat_arm_new && tag == i[1:0]) next_state = SLOT_ARMING;

      state_next[i*2+:2] = next_state;
      final_code[i*MST_STATUS_W+:MST_STATUS_W] = next_code;
      blocked_sent_next[i] = blocked_sent[i] && !wnd_update[i] && next_state == SLOT_OPEN;
    end

    if (candidate_any && window_ok) blocked_sent_next[candidate_tag] = 1'b0;
    if (blocked_now) blocked_sent_next[candidate_tag] = 1'b1;
  end

endmodule
