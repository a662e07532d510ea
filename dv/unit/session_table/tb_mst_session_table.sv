// Session table registers, ARP cache, CAM writes and header sums against a shadow model.
module tb_mst_session_table;

  `include "mst_defs.vh"

  localparam int S = 64;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) $fatal(1, "watchdog: session table test did not finish");
  end

  // DUT PORTS
  logic [31:0] cfg_local_ip = 32'h0a00_0001;
  logic reg_req = 0, reg_we = 0, reg_sel_session = 0, reg_sel_arp = 0;
  logic [19:0] reg_addr = 0;
  logic [31:0] reg_wdata = 0;
  logic [ 3:0] reg_wstrb = 0;
  logic session_reg_ack, session_reg_err, arp_reg_ack, arp_reg_err;
  logic [31:0] session_reg_rdata, arp_reg_rdata;
  logic [S-1:0] eng_closed = '1;
  logic [  5:0] stb_status_session;
  logic [  3:0] eng_st_state;
  logic [31:0] eng_st_snd_una, eng_st_rcv_nxt, eng_st_snd_wnd, eng_st_cwnd, eng_st_srtt, eng_st_rto;
  logic [15:0] sms_st_mss;
  logic [31:0] hsc_st_segments, hsc_st_bytes, hsc_st_descriptors;
  logic [5:0] eng_stb_session = 0;
  logic [23:0] stb_eng_quota;
  logic [15:0] stb_eng_mss;
  logic [3:0] stb_eng_wscale;
  logic stb_eng_ts_offer;
  logic prs_arp_valid = 0;
  logic [31:0] prs_arp_ip = 0;
  logic [47:0] prs_arp_mac = 0;
  logic stb_cam_wr_valid, stb_cam_wr_valid_bit;
  logic [ 5:0] stb_cam_wr_index;
  logic [31:0] stb_cam_wr_peer_ip;
  logic [15:0] stb_cam_wr_peer_port, stb_cam_wr_local_port;
  logic [11:0] stb_cam_wr_vlan_id;
  logic [S-1:0] stb_spec_mode;
  logic [S-1:0] stb_vlan_on_vec;
  logic [S*16-1:0] stb_vlan_tci_vec;
  logic [S*8-1:0] stb_hop_match;
  logic [7:0] stb_arp_valid;
  logic [383:0] stb_arp_mac;
  logic [  5:0] bld_stb_session = 0;
  logic [5:0] eng_tuple_session = 0;
  logic [31:0] stb_tuple_peer_ip;
  logic [15:0] stb_tuple_peer_port, stb_tuple_local_port;
  logic stb_ts_offer;
  logic [15:0] stb_local_port, stb_peer_port, stb_ip_sum, stb_tcp_sum, stb_mss;
  logic [31:0] stb_local_ip, stb_peer_ip;
  logic [3:0] stb_wscale;
  logic thr_wr_valid;
  logic [5:0] thr_wr_session;
  logic [1:0] thr_wr_sel;
  logic [15:0] thr_wr_data;
  logic [5:0] thr_rd_session;
  logic thr_rd_en, thr_rd_host;
  logic [9:0] thr_rd_burst, thr_rd_tokens;
  logic [15:0] thr_rd_period;

  mst_session_table dut (
      .clk                  (clk),
      .rst                  (rst),
      .cfg_local_ip         (cfg_local_ip),
      .reg_req              (reg_req),
      .reg_we               (reg_we),
      .reg_addr             (reg_addr),
      .reg_wdata            (reg_wdata),
      .reg_wstrb            (reg_wstrb),
      .reg_sel_session      (reg_sel_session),
      .reg_sel_arp          (reg_sel_arp),
      .session_reg_ack      (session_reg_ack),
      .session_reg_rdata    (session_reg_rdata),
      .session_reg_err      (session_reg_err),
      .arp_reg_ack          (arp_reg_ack),
      .arp_reg_rdata        (arp_reg_rdata),
      .arp_reg_err          (arp_reg_err),
      .eng_closed           (eng_closed),
      .stb_status_session   (stb_status_session),
      .eng_st_state         (eng_st_state),
      .eng_st_snd_una       (eng_st_snd_una),
      .eng_st_rcv_nxt       (eng_st_rcv_nxt),
      .eng_st_snd_wnd       (eng_st_snd_wnd),
      .eng_st_cwnd          (eng_st_cwnd),
      .eng_st_srtt          (eng_st_srtt),
      .eng_st_rto           (eng_st_rto),
      .sms_st_mss           (sms_st_mss),
      .hsc_st_segments      (hsc_st_segments),
      .hsc_st_bytes         (hsc_st_bytes),
      .hsc_st_descriptors   (hsc_st_descriptors),
      .eng_stb_session      (eng_stb_session),
      .stb_eng_quota        (stb_eng_quota),
      .stb_eng_mss          (stb_eng_mss),
      .stb_eng_wscale       (stb_eng_wscale),
      .stb_eng_ts_offer     (stb_eng_ts_offer),
      .thr_wr_valid         (thr_wr_valid),
      .thr_wr_session       (thr_wr_session),
      .thr_wr_sel           (thr_wr_sel),
      .thr_wr_data          (thr_wr_data),
      .thr_rd_session       (thr_rd_session),
      .thr_rd_en            (thr_rd_en),
      .thr_rd_host          (thr_rd_host),
      .thr_rd_burst         (thr_rd_burst),
      .thr_rd_period        (thr_rd_period),
      .thr_rd_tokens        (thr_rd_tokens),
      .eng_tuple_session    (eng_tuple_session),
      .stb_tuple_peer_ip    (stb_tuple_peer_ip),
      .stb_tuple_peer_port  (stb_tuple_peer_port),
      .stb_tuple_local_port (stb_tuple_local_port),
      .prs_arp_valid        (prs_arp_valid),
      .prs_arp_ip           (prs_arp_ip),
      .prs_arp_mac          (prs_arp_mac),
      .stb_cam_wr_valid     (stb_cam_wr_valid),
      .stb_cam_wr_index     (stb_cam_wr_index),
      .stb_cam_wr_valid_bit (stb_cam_wr_valid_bit),
      .stb_cam_wr_peer_ip   (stb_cam_wr_peer_ip),
      .stb_cam_wr_peer_port (stb_cam_wr_peer_port),
      .stb_cam_wr_local_port(stb_cam_wr_local_port),
      .stb_cam_wr_vlan_id   (stb_cam_wr_vlan_id),
      .stb_spec_mode        (stb_spec_mode),
      .stb_vlan_on_vec      (stb_vlan_on_vec),
      .stb_vlan_tci_vec     (stb_vlan_tci_vec),
      .stb_hop_match        (stb_hop_match),
      .stb_arp_valid        (stb_arp_valid),
      .stb_arp_mac          (stb_arp_mac),
      .bld_stb_session      (bld_stb_session),
      .stb_local_ip         (stb_local_ip),
      .stb_peer_ip          (stb_peer_ip),
      .stb_local_port       (stb_local_port),
      .stb_peer_port        (stb_peer_port),
      .stb_ip_sum           (stb_ip_sum),
      .stb_tcp_sum          (stb_tcp_sum),
      .stb_mss              (stb_mss),
      .stb_wscale           (stb_wscale),
      .stb_ts_offer         (stb_ts_offer)
  );

  // HOST SEGMENT COUNTS
  logic dma_seg_valid = 0, dma_seg_ready = 0, dma_dat_valid = 0, dma_dat_ready = 0;
  logic dma_dat_last = 0, dma_dat_error = 0;
  logic [5:0] dma_seg_session = 0;
  logic [10:0] dma_seg_len = 0;
  logic reg_sel_command = 0, command_reg_ack = 0, command_reg_err = 0;
  logic dma_desc_finish = 0, eng_reset_stb = 0;
  logic [5:0] dma_desc_session = 0, eng_reset_session = 0;
  logic hsc_open_valid;
  logic [5:0] hsc_open_session;

  mst_host_count u_host_count (
      .clk               (clk),
      .rst               (rst),
      .dma_seg_valid     (dma_seg_valid),
      .dma_seg_ready     (dma_seg_ready),
      .dma_seg_session   (dma_seg_session),
      .dma_seg_len       (dma_seg_len),
      .dma_dat_valid     (dma_dat_valid),
      .dma_dat_ready     (dma_dat_ready),
      .dma_dat_last      (dma_dat_last),
      .dma_dat_error     (dma_dat_error),
      .dma_desc_finish   (dma_desc_finish),
      .dma_desc_session  (dma_desc_session),
      .eng_reset_stb     (eng_reset_stb),
      .eng_reset_session (eng_reset_session),
      .reg_req           (reg_req),
      .reg_we            (reg_we),
      .reg_addr          (reg_addr),
      .reg_wdata         (reg_wdata),
      .reg_sel_command   (reg_sel_command),
      .command_reg_ack   (command_reg_ack),
      .command_reg_err   (command_reg_err),
      .hsc_open_valid    (hsc_open_valid),
      .hsc_open_session  (hsc_open_session),
      .stb_status_session(stb_status_session),
      .hsc_st_segments   (hsc_st_segments),
      .hsc_st_bytes      (hsc_st_bytes),
      .hsc_st_descriptors(hsc_st_descriptors)
  );

  // ENGINE STATUS MODEL
  bit [31:0] host_segments[S];  // expected HOST_SEGMENTS and HOST_BYTES
  bit [31:0] host_bytes[S];
  bit [31:0] host_descriptors[S];  // expected HOST_DESCRIPTORS
  logic [31:0] status_word[S][7];
  logic [15:0] send_mss[S];
  always @(posedge clk) begin
    eng_st_state   <= status_word[stb_status_session][0][3:0];
    eng_st_snd_una <= status_word[stb_status_session][1];
    eng_st_rcv_nxt <= status_word[stb_status_session][2];
    eng_st_snd_wnd <= status_word[stb_status_session][3];
    eng_st_cwnd    <= status_word[stb_status_session][4];
    eng_st_srtt    <= status_word[stb_status_session][5];
    eng_st_rto     <= status_word[stb_status_session][6];
    sms_st_mss     <= send_mss[stb_status_session];
  end

  // THROTTLE MODEL
  // The throttle keeps the THR_* registers. It loads a write on the edge that samples
  // thr_wr_valid, and registers the read-back of thr_rd_session on every edge. The free count
  // is set by the testbench between accesses.
  typedef struct {
    longint edge_index;
    int session;
    int sel;
    bit [15:0] data;
  } thr_load_t;

  bit thr_en[S];
  bit [9:0] thr_burst[S];
  bit [15:0] thr_period[S];
  bit thr_host[S];
  bit [9:0] thr_tokens[S];
  thr_load_t thr_loads[$];
  longint ack_edge = -1;  // last edge that sampled session_reg_ack high

  task automatic throttle_reset();
    for (int i = 0; i < S; i++) begin
      thr_en[i] = 0;
      thr_burst[i] = 16;
      thr_period[i] = 1000;
      thr_host[i] = 0;
      thr_tokens[i] = 0;
    end
  endtask

  always @(posedge clk) begin
    thr_rd_en     <= thr_en[thr_rd_session];
    thr_rd_host   <= thr_host[thr_rd_session];
    thr_rd_burst  <= thr_burst[thr_rd_session];
    thr_rd_period <= thr_period[thr_rd_session];
    thr_rd_tokens <= thr_tokens[thr_rd_session];
    if (rst) begin
      throttle_reset();
    end else if (thr_wr_valid) begin
      thr_loads.push_back('{cycle, thr_wr_session, thr_wr_sel, thr_wr_data});
      case (thr_wr_sel)
        MST_THR_SEL_EN: thr_en[thr_wr_session] = thr_wr_data[0];
        MST_THR_SEL_BURST: thr_burst[thr_wr_session] = thr_wr_data[9:0];
        MST_THR_SEL_PERIOD: thr_period[thr_wr_session] = thr_wr_data;
        default: thr_host[thr_wr_session] = thr_wr_data[0];
      endcase
    end
    if (!rst && session_reg_ack) ack_edge = cycle;
  end

  // SHADOW OF THE REGISTERS
  typedef struct {
    bit [31:0] peer_ip;
    bit [15:0] peer_port;
    bit [15:0] local_port;
    bit [16:0] vlan;
    bit [20:0] options;
    bit spec;
    bit [23:0] quota;
    bit [31:0] next_hop;
    bit enable;
    bit thr_en;
    bit [9:0] thr_burst;
    bit [15:0] thr_period;
    bit thr_host;
  } shadow_t;

  // The reset values of the interface document
  function automatic shadow_t shadow_reset();
    shadow_t r = '{default: 0};
    r.thr_burst  = 16;
    r.thr_period = 1000;
    return r;
  endfunction

  shadow_t sh[S];
  int arp_hi_open[8];  // a high-word write of the entry is in flight
  int checks = 0;
  int errors = 0;

  // ARP CACHE REFERENCE
  // The entries are kept edge by edge from the interface's rules. A write takes effect on the
  // edge after the one that samples its request, two edges before the table's answer, which the
  // register file turns into u = b - 2. On one edge the host write goes first and the reply last,
  // a reply skips an entry whose address that edge writes, and a reply leaves a staged low word.
  bit [31:0] arp_ip[8];
  bit [47:0] arp_mac[8];
  bit arp_valid[8];
  bit arp_staged[8];  // a low MAC word waits for its high word
  bit [31:0] arp_staged_value[8];
  bit arp_pending = 0;  // a write sampled on the last edge
  int arp_pending_entry;
  int arp_pending_offset;
  bit [31:0] arp_pending_data;
  bit arp_model_ready = 0;
  int arp_model_edges = 0;

  always @(posedge clk) begin
    bit address_written[8];
    int e;
    if (rst) begin
      for (e = 0; e < 8; e++) begin
        arp_ip[e] = 0;
        arp_mac[e] = 0;
        arp_valid[e] = 0;
        arp_staged[e] = 0;
      end
      arp_pending = 0;
      arp_model_ready = 1;
    end else begin
      for (e = 0; e < 8; e++) address_written[e] = 0;

      // host write
      if (arp_pending) begin
        e = arp_pending_entry;
        case (arp_pending_offset)
          0: begin
            arp_ip[e] = arp_pending_data;
            address_written[e] = 1;
          end
          4: begin
            arp_staged[e] = 1;
            arp_staged_value[e] = arp_pending_data;
          end
          8: begin
            arp_mac[e] = {arp_pending_data[15:0], arp_staged[e] ? arp_staged_value[e] :
                          arp_mac[e][31:0]};
            arp_staged[e] = 0;
          end
          default: arp_valid[e] = arp_pending_data[0];
        endcase
      end

      // parser reply
      if (prs_arp_valid) begin
        for (e = 0; e < 8; e++) begin
          if (!address_written[e] && arp_ip[e] == prs_arp_ip) begin
            arp_mac[e]   = prs_arp_mac;
            arp_valid[e] = 1;
          end
        end
      end

      // request for the next edge
      arp_pending = reg_req && reg_sel_arp && reg_we && reg_addr >= MST_REG_ARP &&
          reg_addr < MST_REG_ARP + 'h80;
      if (arp_pending) begin
        if (reg_wstrb != 4'hf) $fatal(1, "the ARP reference takes whole-word writes only");
        arp_pending_entry = (reg_addr - MST_REG_ARP) / 16;
        arp_pending_offset = (reg_addr - MST_REG_ARP) % 16;
        arp_pending_data = reg_wdata;
      end
    end
  end

  // Every entry's MAC and valid bit equal the reference after every edge.
  always @(negedge clk) begin
    if (arp_model_ready) begin
      arp_model_edges++;
      for (int e = 0; e < 8; e++) begin
        if (stb_arp_mac[48*e+:48] !== arp_mac[e] || stb_arp_valid[e] !== arp_valid[e]) begin
          errors++;
          $error("ARP entry %0d: MAC %h valid %b, reference MAC %h valid %b", e,
                 stb_arp_mac[48*e+:48], stb_arp_valid[e], arp_mac[e], arp_valid[e]);
        end
      end
    end
  end

  // ARP MAC CHANGES
  // An entry's MAC changes only with a high-word write of that entry or a parser reply.
  logic [383:0] arp_mac_before;
  bit reply_before = 0;
  int mac_changes = 0;

  always @(posedge clk) begin
    if (!rst && $past(!rst)) begin
      for (int e = 0; e < 8; e++) begin
        if (stb_arp_mac[48*e+:48] !== arp_mac_before[48*e+:48]) begin
          mac_changes++;
          checks++;
          if (arp_hi_open[e] == 0 && !reply_before) begin
            errors++;
            $error("ARP entry %0d MAC changed to %h without a high-word write or reply", e,
                   stb_arp_mac[48*e+:48]);
          end
        end
      end
    end
    arp_mac_before = stb_arp_mac;
    reply_before = prs_arp_valid;
  end

  typedef struct {
    int index;
    bit valid;
    bit [31:0] ip;
    bit [15:0] peer_port;
    bit [15:0] local_port;
    bit [11:0] vlan_id;
  } cam_t;
  cam_t cam_seen[$];

  always @(posedge clk) begin
    if (!rst && stb_cam_wr_valid)
      cam_seen.push_back('{stb_cam_wr_index, stb_cam_wr_valid_bit, stb_cam_wr_peer_ip,
                         stb_cam_wr_peer_port, stb_cam_wr_local_port, stb_cam_wr_vlan_id});
  end

  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, exp);
    end
  endtask

  task automatic access (bit arp, bit we, int addr, bit [31:0] wdata, bit [3:0] strobes,
                         output bit [31:0] rdata, output bit err);
    int waited = 0;
    reg_req         <= 1'b1;
    reg_we          <= we;
    reg_addr        <= addr;
    reg_wdata       <= wdata;
    reg_wstrb       <= strobes;
    reg_sel_session <= !arp;
    reg_sel_arp     <= arp;
    @(posedge clk);
    reg_req         <= 1'b0;
    reg_sel_session <= 1'b0;
    reg_sel_arp     <= 1'b0;
    reg_addr        <= $urandom;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 10) $fatal(1, "register request not answered");
    end while (!(arp ? arp_reg_ack : session_reg_ack));
    rdata = arp ? arp_reg_rdata : session_reg_rdata;
    err   = arp ? arp_reg_err : session_reg_err;
  endtask

  function automatic bit [31:0] merge(bit [31:0] old_word, bit [31:0] new_word, bit [3:0] strobes);
    for (int lane = 0; lane < 4; lane++)
    if (strobes[lane]) old_word[lane*8+:8] = new_word[lane*8+:8];
    return old_word;
  endfunction

  function automatic bit [31:0] shadow_word(int s, int offset, output bit known);
    known = 1;
    case (offset)
      'h00: return sh[s].peer_ip;
      'h04: return {sh[s].peer_port, sh[s].local_port};
      'h08: return sh[s].vlan;
      'h0c: return sh[s].options;
      'h10: return sh[s].spec;
      'h14: return sh[s].quota;
      'h18: return sh[s].next_hop;
      'h1c: return sh[s].enable;
      'h20: return sh[s].thr_en;
      'h24: return sh[s].thr_burst;
      'h28: return sh[s].thr_period;
      'h2c: return sh[s].thr_host;
      'h74: return thr_tokens[s];
      default: begin
        known = 0;
        return 0;
      end
    endcase
  endfunction

  function automatic bit [47:0] expected_mac(int s);
    bit [31:0] hop = (sh[s].next_hop == 0) ? sh[s].peer_ip : sh[s].next_hop;
    for (int e = 0; e < 8; e++) if (arp_valid[e] && arp_ip[e] == hop) return arp_mac[e];
    return 0;
  endfunction

  // The peer MAC as the builder picks it from the next-hop matches and the ARP cache outputs.
  function automatic bit [47:0] first_word_mac(int s);
    for (int e = 0; e < 8; e++)
    if (stb_hop_match[8*s+e] && stb_arp_valid[e]) return stb_arp_mac[48*e+:48];
    return 0;
  endfunction

  // RFC 1071 sum with the carry folded back
  function automatic bit [15:0] ones_sum(bit [15:0] words[]);
    int unsigned total = 0;
    foreach (words[i]) total += words[i];
    while (total >> 16) total = (total & 16'hffff) + (total >> 16);
    return total[15:0];
  endfunction

  // A THR_* write is taken in every session state, after its strobes merge into the register
  // and the merged field passes the range check (THR_BURST 1 to 1,023, THR_PERIOD not 0).
  function automatic bit thr_write_valid(int offset, bit [31:0] merged);
    case (offset)
      'h20, 'h2c: return 1;
      'h24: return merged[9:0] != 0;
      'h28: return merged[15:0] != 0;
      default: return 0;
    endcase
  endfunction

  function automatic int thr_select(int offset);
    case (offset)
      'h20: return MST_THR_SEL_EN;
      'h24: return MST_THR_SEL_BURST;
      'h28: return MST_THR_SEL_PERIOD;
      default: return MST_THR_SEL_HOST;
    endcase
  endfunction

  task automatic session_write(int s, int offset, bit [31:0] wdata, bit [3:0] strobes = 4'hf);
    bit [31:0] rdata, old_word;
    bit err, known, writable, exp_err;
    bit thr_register;
    int loads_before;
    old_word = shadow_word(s, offset, known);
    thr_register = offset inside {'h20, 'h24, 'h28, 'h2c};
    writable = thr_register ? thr_write_valid(offset, merge(old_word, wdata, strobes)) :
        known && offset != 'h74 && eng_closed[s];
    loads_before = thr_loads.size();
    access (0, 1, MST_REG_SESSION + s * 256 + offset, wdata, strobes, rdata, err);
    expect_eq($sformatf("write error s%0d +%0h", s, offset), err, !writable);
    if (thr_register && writable) begin
      bit [31:0] w = merge(old_word, wdata, strobes);
      thr_load_t load;
      @(negedge clk);
      checks++;
      if (thr_loads.size() != loads_before + 1) begin
        errors++;
        $error("THR write s%0d +%0h: %0d throttle loads, expected one", s, offset,
               thr_loads.size() - loads_before);
      end else begin
        load = thr_loads[loads_before];
        expect_eq($sformatf("THR write s%0d +%0h session", s, offset), load.session, s);
        expect_eq($sformatf("THR write s%0d +%0h select", s, offset), load.sel, thr_select(offset));
        // b is the edge that samples the region's answer, on which the port raises the response
        expect_eq($sformatf("THR write s%0d +%0h edge against b - 1", s, offset), load.edge_index,
                  ack_edge - 1);
        case (offset)
          'h20: begin
            sh[s].thr_en = w[0];
            expect_eq("THR_EN load data", load.data, {15'd0, w[0]});
          end
          'h24: begin
            sh[s].thr_burst = w[9:0];
            expect_eq("THR_BURST load data", load.data, {6'd0, w[9:0]});
          end
          'h28: begin
            sh[s].thr_period = w[15:0];
            expect_eq("THR_PERIOD load data", load.data, w[15:0]);
          end
          default: begin
            sh[s].thr_host = w[0];
            expect_eq("THR_HOST load data", load.data, {15'd0, w[0]});
          end
        endcase
      end
    end else begin
      expect_eq($sformatf("throttle loads after a write to s%0d +%0h", s, offset),
                thr_loads.size(), loads_before);
    end
    if (writable && !thr_register) begin
      bit [31:0] w = merge(old_word, wdata, strobes);
      case (offset)
        'h00: sh[s].peer_ip = w;
        'h04: {sh[s].peer_port, sh[s].local_port} = w;
        'h08: sh[s].vlan = w[16:0];
        'h0c: sh[s].options = w[20:0];
        'h10: sh[s].spec = w[0];
        'h14: sh[s].quota = w[23:0];
        'h18: sh[s].next_hop = w;
        'h1c: sh[s].enable = w[0];
        default: ;
      endcase
      if (offset inside {'h00, 'h04, 'h08, 'h1c}) begin
        @(posedge clk);
        checks++;
        if (cam_seen.size() != 1) begin
          errors++;
          $error("expected one CAM write, saw %0d", cam_seen.size());
        end else begin
          cam_t c = cam_seen.pop_front();
          expect_eq("CAM index", c.index, s);
          expect_eq("CAM valid", c.valid, sh[s].enable);
          expect_eq("CAM peer IP", c.ip, sh[s].peer_ip);
          expect_eq("CAM peer port", c.peer_port, sh[s].peer_port);
          expect_eq("CAM local port", c.local_port, sh[s].local_port);
          expect_eq("CAM VLAN ID", c.vlan_id, sh[s].vlan[16] ? sh[s].vlan[11:0] : 12'd0);
        end
      end
    end
    expect_eq("stray CAM writes", cam_seen.size(), 0);
    cam_seen.delete();
  endtask

  task automatic session_read_check(int s, int offset);
    bit [31:0] rdata, exp;
    bit err, known;
    access (0, 0, MST_REG_SESSION + s * 256 + offset, 0, 0, rdata, err);
    exp = shadow_word(s, offset, known);
    case (offset)
      'h40: begin
        exp   = status_word[s][0][3:0];
        known = 1;
      end
      'h44, 'h48, 'h4c, 'h50, 'h54, 'h58: begin
        exp   = status_word[s][(offset-'h40)/4];
        known = 1;
      end
      'h5c: begin
        exp   = expected_mac(s) [31:0];
        known = 1;
      end
      'h60: begin
        exp   = expected_mac(s) [47:32];
        known = 1;
      end
      'h64: begin
        exp   = {16'd0, send_mss[s]};
        known = 1;
      end
      'h68: begin
        exp   = host_segments[s];
        known = 1;
      end
      'h6c: begin
        exp   = host_bytes[s];
        known = 1;
      end
      'h70: begin
        exp   = host_descriptors[s];
        known = 1;
      end
      default: ;
    endcase
    expect_eq($sformatf("read error s%0d +%0h", s, offset), err, !known);
    if (known) expect_eq($sformatf("read s%0d +%0h", s, offset), rdata, exp);
  endtask

  // HOST SEGMENTS AND COMMANDS
  // A segment counts when its last beat is taken with no read error on any of its beats. An
  // accepted active or passive open clears the session's counts, and nothing else does but rst.

  // A descriptor finishes on the edge of its last beat, or earlier when it fails before its
  // payload, and the DMA reports it on the next edge. An engine reset of the session from the
  // edge its header is taken up to the edge of its last beat drops it from every count. Reset
  // phases: 1 the header edge, 2 a middle beat, 3 the last beat, 4 the edge after the last beat,
  // 5 a middle beat of another session.
  task automatic host_segment(int s, int length, int error_beat = -1, int cut_after = -1,
                              int reset_phase = 0);
    int beats = (length + 15) / 16;
    int reset_session = (reset_phase == 5) ? (s + 1) % S : s;
    bit stale = reset_phase >= 1 && reset_phase <= 3;
    @(negedge clk);
    dma_seg_valid   = 1;
    dma_seg_session = 6'(s);
    dma_seg_len     = 11'(length);
    dma_seg_ready   = $urandom_range(0, 1);
    while (!dma_seg_ready) begin
      @(negedge clk);
      dma_seg_ready = $urandom_range(0, 1);
    end
    eng_reset_stb     = reset_phase == 1;
    eng_reset_session = 6'(reset_session);
    @(negedge clk);
    eng_reset_stb   = 0;
    dma_seg_valid   = 0;
    dma_seg_ready   = 0;
    dma_seg_session = $urandom;
    for (int beat = 0; beat < beats && beat != cut_after; beat++) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
      dma_dat_valid = 1;
      dma_dat_ready = 1;
      dma_dat_last  = beat == beats - 1;
      dma_dat_error = beat == error_beat;
      eng_reset_stb = (reset_phase == 3 && beat == beats - 1) ||
          ((reset_phase == 2 || reset_phase == 5) && beat == beats / 2 && beat != beats - 1);
      @(negedge clk);
      dma_dat_valid = 0;
      dma_dat_ready = 0;
      dma_dat_last  = 0;
      dma_dat_error = 0;
      eng_reset_stb = 0;
    end
    if (cut_after < 0) begin
      dma_desc_finish  = 1;
      dma_desc_session = 6'(s);
      eng_reset_stb    = reset_phase == 4;
      @(negedge clk);
      dma_desc_finish  = 0;
      dma_desc_session = $urandom;
      eng_reset_stb    = 0;
      if (!stale) host_descriptors[s] += 1;
    end
    if (error_beat < 0 && cut_after < 0 && !stale) begin
      host_segments[s] += 1;
      host_bytes[s] += length;
    end
    repeat (2) @(negedge clk);
  endtask

  // A descriptor that fails before its payload (TOO_LONG, BAD_DESC) is reported alone.
  task automatic failed_descriptor(int s);
    @(negedge clk);
    dma_desc_finish  = 1;
    dma_desc_session = 6'(s);
    @(negedge clk);
    dma_desc_finish  = 0;
    host_descriptors[s] += 1;
    repeat (2) @(negedge clk);
  endtask

  // SESSION OPENS
  // An open answered without error gives one pulse to the throttle on the edge after the answer,
  // the edge on which the session's host counts are cleared.
  typedef struct {
    longint edge_index;
    int session;
  } open_t;
  open_t open_pulses[$];
  longint command_ack_edge = -1;
  bit open_check = 0;
  int open_check_session;

  always @(posedge clk) begin
    open_check = 0;
    if (!rst && hsc_open_valid) begin
      open_pulses.push_back('{cycle, hsc_open_session});
      open_check = 1;
      open_check_session = hsc_open_session;
    end
    if (!rst && command_reg_ack) command_ack_edge = cycle;
  end

  always @(negedge clk) begin
    if (open_check) begin
      expect_eq("host counts on the edge of the open pulse", {
                u_host_count.segments_reg[open_check_session],
                u_host_count.descriptors_reg[open_check_session]
                }, 0);
      expect_eq("host bytes on the edge of the open pulse",
                u_host_count.bytes_reg[open_check_session], 0);
    end
  end

  task automatic command(int code, int s, bit refused);
    int pulses_before = open_pulses.size();
    @(negedge clk);
    reg_req         = 1;
    reg_we          = 1;
    reg_sel_command = 1;
    reg_addr        = MST_REG_COMMAND;
    reg_wdata       = (s << 8) | code;
    @(negedge clk);
    reg_req         = 0;
    reg_sel_command = 0;
    reg_addr        = $urandom;
    repeat ($urandom_range(1, 20)) @(negedge clk);
    command_reg_ack = 1;
    command_reg_err = refused;
    @(negedge clk);
    command_reg_ack = 0;
    command_reg_err = 0;
    if (!refused && (code == 1 || code == 2)) begin
      host_segments[s] = 0;
      host_bytes[s] = 0;
      host_descriptors[s] = 0;
    end
    @(negedge clk);
    if (!refused && (code == 1 || code == 2)) begin
      checks++;
      if (open_pulses.size() != pulses_before + 1) begin
        errors++;
        $error("open of session %0d: %0d open pulses, expected one", s,
               open_pulses.size() - pulses_before);
      end else begin
        expect_eq("open pulse session", open_pulses[pulses_before].session, s);
        expect_eq("open pulse edge after the answer", open_pulses[pulses_before].edge_index,
                  command_ack_edge + 1);
      end
    end else begin
      expect_eq($sformatf("open pulses after command %0d", code), open_pulses.size(), pulses_before
                );
    end
  endtask

  task automatic host_counts_check(int s);
    session_read_check(s, 'h68);
    session_read_check(s, 'h6c);
    session_read_check(s, 'h70);
  endtask

  task automatic arp_write(int entry, int offset, bit [31:0] wdata);
    bit [31:0] rdata;
    bit err;
    if (offset == 8) arp_hi_open[entry]++;
    access (1, 1, MST_REG_ARP + entry * 16 + offset, wdata, 4'hf, rdata, err);
    @(negedge clk);
    if (offset == 8) arp_hi_open[entry]--;
    expect_eq("ARP write error", err, 0);
  endtask

  // Returns at the falling edge just before the given edge.
  task automatic wait_for_edge(longint edge_index);
    while (cycle < edge_index) @(negedge clk);
    if (cycle != edge_index) $fatal(1, "edge %0d already passed", edge_index);
  endtask

  task automatic reply_on_edge(longint edge_index, bit [31:0] ip, bit [47:0] mac);
    wait_for_edge(edge_index);
    prs_arp_valid = 1;
    prs_arp_ip    = ip;
    prs_arp_mac   = mac;
    @(negedge clk);
    prs_arp_valid = 0;
  endtask

  // A MAC written to entry 4 in two words while a reply for the entry's address arrives on an
  // edge counted from the edge of the low-word write, or of the high-word write. Every reply
  // before the high-word write's edge leaves the host's whole MAC, and one on that edge or later
  // wins.
  task automatic mac_write_with_reply(string name, bit [47:0] host_mac, bit [47:0] reply_mac,
                                      bit from_high, int offset);
    longint low_edge, high_edge, reply_edge;
    bit [47:0] expected;
    bit [31:0] rdata;
    bit err;
    @(negedge clk);
    low_edge   = cycle + 4;
    high_edge  = low_edge + 8;
    reply_edge = (from_high ? high_edge : low_edge) + offset;
    expected   = (reply_edge < high_edge) ? host_mac : reply_mac;
    fork
      begin
        wait_for_edge(low_edge - 1);
        arp_write(4, 4, host_mac[31:0]);
        wait_for_edge(high_edge - 1);
        arp_write(4, 8, {16'd0, host_mac[47:32]});
      end
      reply_on_edge(reply_edge, 32'hc0a8_0004, reply_mac);
    join
    repeat (2) @(negedge clk);
    expect_eq(name, stb_arp_mac[4*48+:48], expected);
    expect_eq({name, ", valid"}, stb_arp_valid[4], 1);
    access (1, 0, MST_REG_ARP + 4 * 16 + 4, 0, 0, rdata, err);
    expect_eq({name, ", low word read"}, rdata, expected[31:0]);
    access (1, 0, MST_REG_ARP + 4 * 16 + 8, 0, 0, rdata, err);
    expect_eq({name, ", high word read"}, rdata, expected[47:32]);
    check_builder_port(12);
  endtask

  // The MSS that SYN and SYN-ACK offer, 536 for a register field of 0
  function automatic bit [15:0] offered_mss(int s);
    return (sh[s].options[15:0] == 16'd0) ? 16'd536 : sh[s].options[15:0];
  endfunction

  task automatic check_builder_port(int s);
    bit [15:0] ip_words[] = '{
        16'h4500,
        16'h4000,
        16'h4006,
        cfg_local_ip[31:16],
        cfg_local_ip[15:0],
        sh[s].peer_ip[31:16],
        sh[s].peer_ip[15:0]
    };
    bit [15:0] tcp_words[] = '{
        cfg_local_ip[31:16],
        cfg_local_ip[15:0],
        sh[s].peer_ip[31:16],
        sh[s].peer_ip[15:0],
        16'h0006,
        sh[s].local_port,
        sh[s].peer_port
    };
    @(negedge clk);
    bld_stb_session = s;
    eng_stb_session = s;
    @(negedge clk);
    expect_eq("builder peer MAC", first_word_mac(s), expected_mac(s));
    expect_eq("builder VLAN on", stb_vlan_on_vec[s], sh[s].vlan[16]);
    expect_eq("builder VLAN TCI", stb_vlan_tci_vec[16*s+:16], sh[s].vlan[15:0]);
    expect_eq("builder local IP", stb_local_ip, cfg_local_ip);
    expect_eq("builder peer IP", stb_peer_ip, sh[s].peer_ip);
    expect_eq("builder ports", {stb_peer_port, stb_local_port}, {sh[s].peer_port, sh[s].local_port
              });
    expect_eq("builder MSS", stb_mss, offered_mss(s));
    expect_eq("builder window scale", stb_wscale, sh[s].options[19:16]);
    expect_eq("builder timestamps", stb_ts_offer, sh[s].options[20]);
    expect_eq("IPv4 header sum", stb_ip_sum, ones_sum(ip_words));
    expect_eq("TCP constant sum", stb_tcp_sum, ones_sum(tcp_words));
    eng_tuple_session = s;
    @(negedge clk);
    expect_eq("tuple port peer IP", stb_tuple_peer_ip, sh[s].peer_ip);
    expect_eq("tuple port ports", {stb_tuple_peer_port, stb_tuple_local_port},
              {sh[s].peer_port, sh[s].local_port});
    expect_eq("engine quota", stb_eng_quota, sh[s].quota);
    expect_eq("engine MSS", stb_eng_mss, offered_mss(s));
    expect_eq("engine window scale", stb_eng_wscale, sh[s].options[19:16]);
    expect_eq("engine timestamps", stb_eng_ts_offer, sh[s].options[20]);
    expect_eq("speculative mode", stb_spec_mode[s], sh[s].spec);
    expect_eq("VLAN vector", stb_vlan_on_vec, vlan_vector());
  endtask

  function automatic logic [S-1:0] vlan_vector();
    for (int i = 0; i < S; i++) vlan_vector[i] = sh[i].vlan[16];
  endfunction

  task automatic configure(int s);
    session_write(s, 'h00, $urandom);
    session_write(s, 'h04, $urandom);
    session_write(s, 'h08, $urandom);
    session_write(s, 'h0c, $urandom);
    session_write(s, 'h10, $urandom);
    session_write(s, 'h14, $urandom);
    session_write(s, 'h1c, 1);
  endtask

  bit [31:0] rdata;
  bit err;
  int s;
  int offsets[] = '{
      'h00,
      'h04,
      'h08,
      'h0c,
      'h10,
      'h14,
      'h18,
      'h1c,
      'h40,
      'h44,
      'h48,
      'h4c,
      'h50,
      'h54,
      'h58,
      'h5c,
      'h60,
      'h64,
      'h68,
      'h70,
      'h20,
      'h24,
      'h28,
      'h2c,
      'h74,
      'h30,
      'h78,
      'h80,
      'hfc
  };

  // THROTTLE REGISTERS
  // Reset values, the range checks after the strobe merge, the free count, and every register
  // written in every TCP state, each load checked against edge b - 1.
  task automatic throttle_registers();
    int t = 21;
    for (int i = 0; i < S; i += 9) begin
      foreach (offsets[k]) if (offsets[k] inside {'h20, 'h24, 'h28, 'h2c, 'h74})
        session_read_check(i, offsets[k]);
    end

    // THR_BURST: 1 to 1,023 in bits 9:0, bits above ignored
    session_write(t, 'h24, 0);
    session_write(t, 'h24, 1);
    session_write(t, 'h24, 1023);
    session_write(t, 'h24, 1024);
    session_write(t, 'h24, 32'hffff_fc00);
    session_write(t, 'h24, 32'h0000_0401);
    session_read_check(t, 'h24);

    // THR_BURST: the strobes merge first
    session_write(t, 'h24, 32'h0000_0100);
    session_write(t, 'h24, 32'h0000_0000, 4'b0010);
    session_read_check(t, 'h24);
    session_write(t, 'h24, 32'h0000_0005);
    session_write(t, 'h24, 32'h0000_0100, 4'b0001);
    session_read_check(t, 'h24);
    session_write(t, 'h24, 32'h0000_0105);
    session_write(t, 'h24, 32'h0000_0200, 4'b0010);
    session_write(t, 'h24, 32'h0000_0000, 4'b1100);
    session_write(t, 'h24, 32'h0000_0000, 4'b0000);
    session_read_check(t, 'h24);

    // THR_PERIOD: 1 to 65,535 in bits 15:0
    session_write(t, 'h28, 0);
    session_write(t, 'h28, 1);
    session_write(t, 'h28, 65535);
    session_write(t, 'h28, 32'h0001_0000);
    session_write(t, 'h28, 32'h0000_1200);
    session_write(t, 'h28, 32'h0000_0000, 4'b0010);
    session_read_check(t, 'h28);
    session_write(t, 'h28, 32'h0000_0012);
    session_write(t, 'h28, 32'h0000_ff00, 4'b0001);
    session_write(t, 'h28, 32'h0000_ff00, 4'b0010);
    session_read_check(t, 'h28);

    // THR_EN and THR_HOST take bit 0
    session_write(t, 'h20, 32'hffff_fffe);
    session_write(t, 'h20, 32'h0000_0001);
    session_write(t, 'h20, 32'h0000_0000, 4'b1110);
    session_read_check(t, 'h20);
    session_write(t, 'h2c, 32'h0000_0003);
    session_write(t, 'h2c, 32'h0000_0000, 4'b0000);
    session_read_check(t, 'h2c);

    // THR_TOKENS reads the free count and refuses writes
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      thr_tokens[t] = (n == 0) ? 10'd0 : (n == 1) ? 10'd1023 : 10'($urandom);
      session_read_check(t, 'h74);
    end
    session_write(t, 'h74, 5);
    session_read_check(t, 'h74);

    // Every register in every TCP state, with the session closed only in CLOSED
    for (int state = 0; state <= 10; state++) begin
      status_word[t][0] = state;
      eng_closed[t] = state == 0;
      session_write(t, 'h20, state % 2);
      session_write(t, 'h24, $urandom_range(1, 1023));
      session_write(t, 'h28, $urandom_range(1, 65535));
      session_write(t, 'h2c, (state / 2) % 2);
      session_write(t, 'h24, 0);
      session_write(t, 'h28, 0);
      session_write(t, 'h14, $urandom);
      session_read_check(t, 'h40);
      foreach (offsets[k]) if (offsets[k] inside {'h14, 'h20, 'h24, 'h28, 'h2c})
        session_read_check(t, offsets[k]);
    end
    eng_closed[t] = 1;

    // Back-to-back THR writes to neighbouring sessions
    for (int n = 0; n < 200; n++) begin
      int u = $urandom_range(t - 1, t + 1);
      eng_closed[u] = $urandom_range(0, 1);
      session_write(u, 'h20 + 4 * $urandom_range(0, 3), $urandom_range(0, 3) == 0 ? 0 : $urandom,
                    $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hf);
    end
    for (int u = t - 1; u <= t + 1; u++) begin
      eng_closed[u] = 1;
      foreach (offsets[k]) if (offsets[k] inside {'h20, 'h24, 'h28, 'h2c})
        session_read_check(u, offsets[k]);
    end
  endtask

  initial begin
    for (int i = 0; i < S; i++) sh[i] = shadow_reset();
    for (int i = 0; i < S; i++) for (int w = 0; w < 7; w++) status_word[i][w] = $urandom;
    for (int i = 0; i < S; i++) send_mss[i] = 16'($urandom_range(0, 1460));
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    expect_eq("VLAN vector after reset", stb_vlan_on_vec, 0);

    // Every session configured while CLOSED, then read back
    for (s = 0; s < S; s++) configure(s);
    for (s = 0; s < S; s++) begin
      foreach (offsets[i]) session_read_check(s, offsets[i]);
      check_builder_port(s);
    end

    // Byte strobes
    session_write(5, 'h04, 32'haabbccdd, 4'b0101);
    session_read_check(5, 'h04);
    check_builder_port(5);

    // Offered MSS of 0 and 1, each read back as written
    session_write(6, 'h0c, 32'h0017_0000);
    session_read_check(6, 'h0c);
    check_builder_port(6);
    expect_eq("builder MSS for a register of 0", stb_mss, 536);
    expect_eq("engine MSS for a register of 0", stb_eng_mss, 536);
    session_write(6, 'h0c, 32'h0000_0001);
    session_read_check(6, 'h0c);
    check_builder_port(6);
    expect_eq("builder MSS for a register of 1", stb_mss, 1);

    // Writes while the session is open are refused and change nothing
    eng_closed[9] = 1'b0;
    session_write(9, 'h00, 32'h1111_2222);
    session_write(9, 'h14, 32'h10);
    session_write(9, 'h08, {15'd0, !sh[9].vlan[16], 16'h0123});
    session_read_check(9, 'h00);
    session_read_check(9, 'h14);
    check_builder_port(9);
    eng_closed[9] = 1'b1;
    session_write(9, 'h14, 32'h10);
    session_read_check(9, 'h14);

    throttle_registers();

    // Host segment counts: kept segments, read errors on a middle and the last beat, a segment
    // cut before its last beat, opens that clear and commands that do not, and the wrap
    for (int i = 0; i < 4; i++) host_counts_check(i);
    host_segment(4, 100);
    host_segment(4, 1460);
    host_segment(4, 1);
    host_counts_check(4);
    host_segment(4, 600, 10);
    host_segment(4, 600, 37);
    host_segment(4, 600, -1, 20);
    host_segment(4, 33);
    host_counts_check(4);
    host_segment(5, 16);
    command(1, 4, 1);
    host_counts_check(4);
    command(3, 4, 0);
    command(4, 4, 0);
    command(5, 4, 0);
    host_counts_check(4);
    command(1, 4, 0);
    host_counts_check(4);
    host_counts_check(5);
    host_segment(4, 200);
    command(2, 5, 0);
    host_counts_check(4);
    host_counts_check(5);
    failed_descriptor(5);
    failed_descriptor(4);
    host_counts_check(4);
    host_counts_check(5);
    for (int phase = 1; phase <= 5; phase++) begin
      host_segment(7, 16 * phase + 40, -1, -1, phase);
      host_counts_check(7);
      host_counts_check(8);
    end
    host_segment(7, 16, -1, -1, 3);  // one beat, reset on it
    host_segment(7, 300, 2, -1, 2);  // read error and reset
    host_counts_check(7);
    u_host_count.descriptors_reg[6] = 32'hffff_ffff;
    host_descriptors[6] = 32'hffff_ffff;
    u_host_count.segments_reg[6] = 32'hffff_fffe;
    u_host_count.bytes_reg[6] = 32'hffff_ff00;
    host_segments[6] = 32'hffff_fffe;
    host_bytes[6] = 32'hffff_ff00;
    for (int i = 0; i < 3; i++) host_segment(6, 200);
    host_counts_check(6);
    for (int i = 0; i < 40; i++) begin
      automatic int t = $urandom_range(0, S - 1);
      if ($urandom_range(0, 5) == 0) command($urandom_range(1, 5), t, $urandom_range(0, 1));
      else host_segment(t, $urandom_range(1, 1460), $urandom_range(0, 3) == 0 ? 0 : -1);
      host_counts_check(t);
    end

    // Status words and unmapped offsets
    session_write(3, 'h40, 1);
    session_write(3, 'h80, 1);

    // ARP: on-link peer, then a next hop
    for (int e = 0; e < 8; e++) begin
      arp_write(e, 0, 32'hc0a8_0000 + e);
      arp_write(e, 4, 32'h1000_0000 + e);
      arp_write(e, 8, 32'h0000_2000 + e);
      arp_write(e, 12, e % 2);
    end
    session_write(12, 'h00, 32'hc0a8_0003);
    check_builder_port(12);
    session_read_check(12, 'h5c);
    session_read_check(12, 'h60);
    session_write(12, 'h18, 32'hc0a8_0004);
    check_builder_port(12);
    session_write(12, 'h18, 32'hc0a8_0005);
    check_builder_port(12);
    access (1, 0, MST_REG_ARP + 2 * 16 + 4, 0, 0, rdata, err);
    expect_eq("ARP MAC read", rdata, 32'h1000_0002);
    access (1, 0, MST_REG_ARP + 8 * 16, 0, 0, rdata, err);
    expect_eq("ARP out of range", err, 1);

    // A parser reply updates the matching entry and makes it valid
    @(negedge clk);
    prs_arp_valid = 1;
    prs_arp_ip    = 32'hc0a8_0004;
    prs_arp_mac   = 48'h0a0b_0c0d_0e0f;
    @(negedge clk);
    prs_arp_valid = 0;
    expect_eq("MAC set by a reply", stb_arp_mac[4*48+:48], 48'h0a0b_0c0d_0e0f);
    session_write(12, 'h18, 32'hc0a8_0004);
    check_builder_port(12);

    // MAC staging: the low word waits for the high word, reads return the MAC in force, and a
    // high word alone commits the low word in force
    arp_write(4, 4, 32'h7777_6666);
    check_builder_port(12);
    access (1, 0, MST_REG_ARP + 4 * 16 + 4, 0, 0, rdata, err);
    expect_eq("ARP low word read while staged", rdata, 32'h0c0d_0e0f);
    arp_write(4, 8, 32'h0000_8888);
    check_builder_port(12);
    expect_eq("ARP MAC committed whole", stb_arp_mac[4*48+:48], 48'h8888_7777_6666);
    arp_write(4, 8, 32'h0000_9999);
    check_builder_port(12);
    expect_eq("ARP high word alone", stb_arp_mac[4*48+:48], 48'h9999_7777_6666);

    // A reply between the two words of a host MAC write, on each edge around both words
    mac_write_with_reply("reply after the low word", 48'habab_1212_3434, 48'h0c0c_0d0d_0e0e, 0, 1);
    mac_write_with_reply("reply two edges before the low word", 48'habab_1212_3401,
                         48'h0c0c_0d0d_0e01, 0, -2);
    mac_write_with_reply("reply on the edge before the low word", 48'habab_1212_3402,
                         48'h0c0c_0d0d_0e02, 0, -1);
    mac_write_with_reply("reply on the low word's edge", 48'habab_1212_3403, 48'h0c0c_0d0d_0e03, 0,
                         0);
    mac_write_with_reply("reply four edges after the low word", 48'habab_1212_3404,
                         48'h0c0c_0d0d_0e04, 0, 4);
    mac_write_with_reply("reply on the edge before the high word", 48'habab_1212_3405,
                         48'h0c0c_0d0d_0e05, 1, -1);
    mac_write_with_reply("reply on the high word's edge", 48'habab_1212_3406, 48'h0c0c_0d0d_0e06,
                         1, 0);
    mac_write_with_reply("reply after the high word", 48'habab_1212_3407, 48'h0c0c_0d0d_0e07, 1,
                         1);

    // A reply on the low word's edge keeps it staged until the high word, and no longer
    mac_write_with_reply("reply on the low word's edge again", 48'habab_1212_3408,
                         48'h0c0c_0d0d_0e08, 0, 0);
    arp_write(4, 8, 32'h0000_cdcd);
    expect_eq("high word alone after a kept word", stb_arp_mac[4*48+:48], 48'hcdcd_1212_3408);

    // With no word staged, a high word after a reply keeps the reply's low word
    reply_on_edge(cycle + 1, 32'hc0a8_0004, 48'h0c0c_0d0d_0e09);
    arp_write(4, 8, 32'h0000_efef);
    check_builder_port(12);
    expect_eq("high word alone after a reply", stb_arp_mac[4*48+:48], 48'hefef_0d0d_0e09);

    // A reply matched against an address that is rewritten on the same edge is not applied.
    // The write is applied on the second edge after its request, and so is the reply.
    fork
      arp_write(4, 0, 32'hc0a8_0044);
      begin
        @(negedge clk);
        prs_arp_valid = 1;
        prs_arp_ip    = 32'hc0a8_0004;
        prs_arp_mac   = 48'h0909_0808_0707;
        @(negedge clk);
        prs_arp_valid = 0;
      end
    join
    access (1, 0, MST_REG_ARP + 4 * 16 + 4, 0, 0, rdata, err);
    expect_eq("ARP MAC after a reply that met an address write", rdata, arp_mac[4][31:0]);
    arp_write(4, 0, 32'hc0a8_0004);
    check_builder_port(12);

    // An address written into a lower valid entry takes over the session, and leaves again
    arp_write(1, 0, 32'hc0a8_0004);
    check_builder_port(12);
    arp_write(1, 12, 0);
    check_builder_port(12);
    arp_write(1, 12, 1);
    arp_write(1, 0, 32'hc0a8_0001);
    check_builder_port(12);

    // The header sums follow a change of the local IP on the next read
    cfg_local_ip = 32'hac10_ffff;
    for (s = 0; s < S; s += 7) check_builder_port(s);

    // Random traffic with open and closed sessions
    for (int n = 0; n < 3000; n++) begin
      s = $urandom_range(0, S - 1);
      eng_closed[s] = $urandom_range(0, 3) != 0;
      if ($urandom_range(0, 9) == 0) begin
        // an entry takes the next hop or peer address of a random session
        int e, t, reply_delay, reply_entry;
        bit reply_on;
        e = $urandom_range(0, 7);
        t = $urandom_range(0, S - 1);
        reply_delay = $urandom_range(0, 7);
        reply_entry = $urandom_range(0, 7);
        reply_on = $urandom_range(0, 1);
        fork
          case ($urandom_range(0, 3))
            0: arp_write(e, 0, (sh[t].next_hop == 0) ? sh[t].peer_ip : sh[t].next_hop);
            1: arp_write(e, 4, $urandom);
            2: arp_write(e, 8, $urandom);
            default: arp_write(e, 12, $urandom);
          endcase
          if (reply_on) begin
            // an address that an entry holds when the reply starts
            @(negedge clk);
            repeat (reply_delay) @(negedge clk);
            reply_on_edge(cycle, arp_ip[reply_entry], {$urandom, 16'($urandom)});
          end
        join
        check_builder_port(t);
      end else if ($urandom_range(0, 1))
        session_write(s, offsets[$urandom_range(0, offsets.size()-1)], $urandom, $urandom);
      else session_read_check(s, offsets[$urandom_range(0, offsets.size()-1)]);
    end
    for (s = 0; s < S; s++) check_builder_port(s);

    // Reset in the middle of a request, then a request in the first cycle after it. The engine
    // is reset with the table, so every session is closed.
    arp_write(3, 4, 32'h5a5a_5a5a);
    eng_closed = '1;
    fork
      access (0, 0, MST_REG_SESSION + 256, 0, 0, rdata, err);
      begin
        @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        rst             <= 1'b0;
        reg_req         <= 1'b1;
        reg_we          <= 1'b1;
        reg_addr        <= MST_REG_SESSION + 256 * 2 + 'h10;
        reg_wdata       <= 1;
        reg_wstrb       <= 4'hf;
        reg_sel_session <= 1'b1;
        @(posedge clk);
        reg_req         <= 1'b0;
        reg_sel_session <= 1'b0;
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
    for (s = 0; s < S; s++) sh[s] = shadow_reset();
    for (s = 0; s < S; s++) host_segments[s] = 0;
    for (s = 0; s < S; s++) host_bytes[s] = 0;
    for (s = 0; s < S; s++) host_descriptors[s] = 0;
    host_counts_check(4);
    host_counts_check(6);
    sh[2].spec = 1;
    // A low word staged before a reset is gone
    arp_write(3, 8, 32'h0000_4444);
    arp_write(3, 12, 1);
    access (1, 0, MST_REG_ARP + 3 * 16 + 4, 0, 0, rdata, err);
    expect_eq("ARP low word after reset", rdata, 0);
    session_read_check(2, 'h10);
    session_read_check(2, 'h0c);
    session_read_check(7, 'h1c);
    foreach (offsets[k]) if (offsets[k] inside {'h20, 'h24, 'h28, 'h2c, 'h74})
      session_read_check(21, offsets[k]);
    check_builder_port(2);
    expect_eq("builder MSS at the reset value", stb_mss, 536);
    expect_eq("engine MSS at the reset value", stb_eng_mss, 536);

    if (mac_changes < 20) begin
      errors++;
      $error("only %0d ARP MAC changes seen", mac_changes);
    end
    if (arp_model_edges < 10000) begin
      errors++;
      $error("the ARP reference was compared on only %0d edges", arp_model_edges);
    end
    if (errors == 0 && checks > 1000)
      $display("PASS session_table: %0d checks, ARP entries compared on %0d edges", checks,
               arp_model_edges);
    else $error("session_table: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
