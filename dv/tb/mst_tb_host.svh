// GLOBAL SETUP

task automatic host_init();
  mst_session_cfg c;
  bit [31:0] id;
  c = sb.cfg[0];
  axil.read_ok(REG_ID, id);
  if (id != ID_VALUE) tb_error($sformatf("ID register reads %08h", id));
  axil.write_ok(REG_LOCAL_MAC_LO, c.local_mac[31:0]);
  axil.write_ok(REG_LOCAL_MAC_HI, {16'd0, c.local_mac[47:32]});
  axil.write_ok(REG_LOCAL_IP, c.local_ip);
  axil.write_ok(REG_ARP_IP, c.peer_ip);
  axil.write_ok(REG_ARP_MAC_LO, c.peer_mac[31:0]);
  axil.write_ok(REG_ARP_MAC_HI, {16'd0, c.peer_mac[47:32]});
  axil.write_ok(REG_ARP_VALID, 32'd1);
  axil.write_ok(REG_ORDER_RESERVE, 32'd1024);
  axil.write_ok(REG_CONTROL, 32'd3);
endtask

// Tick in clock cycles, timestamp clock in ticks, RTO values in ticks
task automatic host_timers(int tick_cycles, int ts_prescale, int rto_init, int rto_min, int rto_max);
  axil.write_ok(REG_TICK_CYCLES, tick_cycles);
  axil.write_ok(REG_TS_PRESCALE, ts_prescale);
  axil.write_ok(REG_RTO_INIT, rto_init);
  axil.write_ok(REG_RTO_MIN, rto_min);
  axil.write_ok(REG_RTO_MAX, rto_max);
endtask

// SESSIONS

function automatic bit [19:0] session_reg(int s, bit [19:0] offset);
  return MST_REG_SESSION + 20'(s * SESSION_STRIDE) + offset;
endfunction

task automatic session_setup(int s, bit vlan, bit ts, bit speculative);
  mst_session_cfg c;
  c = sb.cfg[s];
  c.vlan_en = vlan;
  c.ts_on = ts;
  sb.spec_mode[s] = speculative;
  axil.write_ok(session_reg(s, REG_S_PEER_IP), c.peer_ip);
  axil.write_ok(session_reg(s, REG_S_PORTS), {c.peer_port, c.local_port});
  axil.write_ok(session_reg(s, REG_S_VLAN), {15'd0, vlan, c.vlan_tci});
  axil.write_ok(session_reg(s, REG_S_OPTIONS), {11'd0, ts, c.wscale, c.mss});
  axil.write_ok(session_reg(s, REG_S_MODE), {31'd0, speculative});
  axil.write_ok(session_reg(s, REG_S_QUOTA), 32'd65536);
  axil.write_ok(session_reg(s, REG_S_NEXT_HOP), 32'd0);
  axil.write_ok(session_reg(s, REG_S_MATCH), 32'd1);

  // peer side of the same connection
  peer.conn[s].vlan_en = vlan;
  peer.conn[s].vlan_tci = c.vlan_tci;
  peer.conn[s].mac = c.peer_mac;
  peer.conn[s].dut_mac = c.local_mac;
  peer.conn[s].ip = c.peer_ip;
  peer.conn[s].dut_ip = c.local_ip;
  peer.conn[s].port = c.peer_port;
  peer.conn[s].dut_port = c.local_port;
  peer.conn[s].ts_offer = ts;
  peer.conn[s].state = PEER_LISTEN;
endtask

task automatic session_command(int s, bit [2:0] command, bit [31:0] argument, bit use_argument);
  axil.write_ok(REG_CMD_ARG, argument);
  axil.write_ok(REG_CMD, {15'd0, use_argument, 2'd0, 6'(s), 5'd0, command});
endtask

task automatic session_state(int s, output bit [3:0] state);
  bit [31:0] v;
  axil.read_ok(session_reg(s, REG_S_STATE), v);
  state = v[3:0];
endtask

// Active open with a chosen ISS; the peer answers on its own unless scripted
task automatic session_open(int s, bit [31:0] iss, int timeout = 4000);
  bit [3:0] state;
  session_command(s, MST_CMD_OPEN, iss, 1'b1);
  state = MST_STATE_CLOSED;
  repeat (timeout / 20) begin
    session_state(s, state);
    if (state == MST_STATE_ESTABLISHED && peer.conn[s].state == PEER_ESTABLISHED) break;
    repeat (10) @(posedge clk);
  end
  sb.open_session(s, iss);
  sb.cfg[s].ts_on = peer.conn[s].ts_on;
  if (state != MST_STATE_ESTABLISHED) begin
    tb_error($sformatf("session %0d did not open, state %0d", s, state));
    sb.sendable[s] = 1'b0;
  end
endtask

task automatic session_close(int s, int timeout = 20000);
  bit [3:0] state;
  session_command(s, MST_CMD_CLOSE, 32'd0, 1'b0);
  sb.sendable[s] = 1'b0;
  repeat (timeout / 20) begin
    session_state(s, state);
    if (state == MST_STATE_CLOSED || state == MST_STATE_TIME_WAIT) break;
    repeat (10) @(posedge clk);
  end
  if (state != MST_STATE_CLOSED && state != MST_STATE_TIME_WAIT) tb_error($sformatf("session %0d did not close, state %0d", s, state));
endtask

task automatic session_snd_una(int s, output bit [31:0] value);
  axil.read_ok(session_reg(s, REG_S_SND_UNA), value);
endtask

// TEMPLATES

task automatic template_select(int s, int t);
  axil.write_ok(REG_T_SELECT, {23'd0, 6'(s), 3'(t)});
endtask

// FIX BodyLength digits and CheckSum trailer are found in the placeholder text
task automatic template_load(int s, int t, mst_template tmpl, output bit accepted);
  bit [31:0] status;
  bit [1:0] resp;
  int bodylen_digits, bodylen_offset, trailer;
  template_select(s, t);
  axil.write_ok(REG_T_CMD, T_CMD_INVALIDATE);
  axil.write_ok(REG_T_LEN, tmpl.length());
  bodylen_offset = 0;
  bodylen_digits = 0;
  trailer = -1;
  if (tmpl.fix_en) begin
    bodylen_offset = fix_find(tmpl.payload, "\0019=", 0) + 3;
    while (tmpl.payload[bodylen_offset+bodylen_digits] != 8'h01) bodylen_digits++;
    trailer = fix_trailer(tmpl.payload);
  end
  axil.write_ok(REG_T_BODYLEN, {tmpl.fix_en, 21'd0, 2'(bodylen_digits), 8'(bodylen_offset)});
  axil.write_ok(REG_T_TRAILER, {tmpl.fix_en, 23'd0, 8'(trailer + 3)});
  axil.write_ok(REG_T_BALANCE, {tmpl.balance_en, 23'd0, 8'(tmpl.balance_offset)});
  foreach (tmpl.field[f]) begin
    field_t d;
    d = tmpl.field[f];
    axil.write_ok(REG_T_FIELD + 20'(16 * f), {d.valid, 7'd0, 4'(d.scale), 2'd0, 2'(d.kind), 3'd0, 5'(d.width), 8'(d.offset)});
    axil.write_ok(REG_T_FIELD + 20'(16 * f + 4), d.limit[31:0]);
    axil.write_ok(REG_T_FIELD + 20'(16 * f + 8), d.limit[63:32]);
  end
  for (int i = 0; i < tmpl.length(); i += 4) begin
    bit [31:0] word;
    for (int k = 0; k < 4; k++) word[8*k+:8] = (i + k < tmpl.length()) ? tmpl.payload[i+k] : 8'h00;
    axil.write_ok(REG_T_PAYLOAD + 20'(i), word);
  end
  axil.write(REG_T_CMD, T_CMD_COMMIT, resp);
  axil.read_ok(REG_T_STATUS, status);
  accepted = resp == MST_RESP_OKAY && status[0];
  if (!accepted) $display("template %0d of session %0d refused with commit code %0d", t, s, status[7:4]);
  sb.tmpl[s][t] = tmpl;
  sb.tmpl_valid[s][t] = accepted;
endtask

task automatic template_must_load(int s, int t, mst_template tmpl);
  bit accepted;
  template_load(s, t, tmpl, accepted);
  if (!accepted) tb_error($sformatf("template %0d of session %0d refused", t, s));
endtask
