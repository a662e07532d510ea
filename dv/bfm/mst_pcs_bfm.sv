module mst_pcs_bfm
  import mst_types_pkg::*;
  import mst_bfm_pkg::*;
(
    input  logic        clk,
    input  logic        rst,
    input  longint      edge_count,

    input  logic [63:0] tx_data,
    input  logic [ 7:0] tx_ctrl,

    output logic [63:0] rx_data,
    output logic [ 7:0] rx_ctrl
);

  localparam [7:0] IDLE  = 8'h07;
  localparam [7:0] START = 8'hfb;
  localparam [7:0] TERM  = 8'hfd;
  localparam [7:0] ERROR = 8'hfe;

  // TRANSMIT MONITOR

  mst_wire_frame tx_frames[$];   // every frame seen, for the scoreboard
  mst_wire_frame tx_starts[$];   // every start word as it leaves, frame still open
  mst_pcap       tx_pcap;
  mst_pcap       tx_bad_pcap;
  mst_pcap       rx_pcap;
  mst_pcap       wire_pcap;      // both directions
  int            tx_good;
  int            tx_bad;
  int            tx_protocol_errors;
  int            tx_unknown_edges;
  int            min_gap = 9;    // bytes from a terminate, included, to the next start
  int            ipg_total;
  int            ipg_min = 1 << 30;
  longint        last_sof_edge = -1;

  typedef enum int {MON_IDLE, MON_PREAMBLE, MON_FRAME, MON_ERROR} mon_state_t;
  mon_state_t    mon_state = MON_IDLE;
  int            preamble_left;
  int            idle_run;
  mst_wire_frame cur;

  function automatic void open_pcaps(string dir);
    tx_pcap     = new({dir, "/tx.pcap"});
    tx_bad_pcap = new({dir, "/tx_bad.pcap"});
    rx_pcap     = new({dir, "/rx.pcap"});
    wire_pcap   = new({dir, "/wire.pcap"});
  endfunction

  function automatic void close_pcaps();
    if (tx_pcap != null) tx_pcap.close();
    if (tx_bad_pcap != null) tx_bad_pcap.close();
    if (rx_pcap != null) rx_pcap.close();
    if (wire_pcap != null) wire_pcap.close();
  endfunction

  int            expect_errors;  // provoked by a self-test, counted but not reported as errors

  function automatic void tx_protocol_error(string what);
    tx_protocol_errors++;
    if (expect_errors > 0) begin
      expect_errors--;
      $display("pcs: expected: %s at edge %0d", what, edge_count);
    end else $error("pcs: %s at edge %0d", what, edge_count);
  endfunction

  function automatic void finish_frame(frame_status_t status);
    bytes_t body;
    bit [31:0] fcs;
    cur.end_edge = edge_count;
    cur.status = status;
    if (status == FRAME_GOOD) begin
      if (cur.data.size() < 64) tx_protocol_error($sformatf("runt frame of %0d bytes", cur.data.size()));
      fcs = link_crc(cur.data, cur.data.size() - 4);
      if (cur.data.size() < 8 || {cur.data[$], cur.data[$-1], cur.data[$-2], cur.data[$-3]} != fcs)
        cur.status = FRAME_BAD_FCS;
    end
    body = cur.without_fcs();
    if (cur.status == FRAME_GOOD) begin
      tx_good++;
      if (tx_pcap != null) tx_pcap.write(body, cur.start_edge);
      if (wire_pcap != null) wire_pcap.write(body, cur.start_edge);
    end else begin
      tx_bad++;
      if (tx_bad_pcap != null) tx_bad_pcap.write(cur.data, cur.start_edge);
    end
    tx_frames.push_back(cur);
    mon_state = MON_IDLE;
    idle_run = (status == FRAME_GOOD) ? 1 : 0;
  endfunction

  function automatic void start_frame(bit lane4);
    cur = new();
    cur.lane4 = lane4;
    cur.start_edge = edge_count;
    cur.idle_before = idle_run;
    if (last_sof_edge >= 0) begin
      ipg_total += idle_run;
      if (idle_run < ipg_min) ipg_min = idle_run;
      if (idle_run < min_gap) tx_protocol_error($sformatf("gap of %0d idle bytes before a start", idle_run));
    end
    last_sof_edge = edge_count;
    tx_starts.push_back(cur);
    mon_state = MON_PREAMBLE;
    preamble_left = 6;
  endfunction

  // Words are sampled between edges, so a word belongs to the edge that loaded it.
  always @(negedge clk) begin
    if (rst) begin
      if (mon_state != MON_IDLE) mon_state = MON_IDLE;
    end else if ($isunknown({tx_data, tx_ctrl})) begin
      tx_unknown_edges++;
      if (tx_unknown_edges == 1) $error("pcs: transmit bus unknown at edge %0d", edge_count);
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        bit       c;
        bit [7:0] d;
        c = tx_ctrl[lane];
        d = tx_data[8*lane+:8];
        case (mon_state)
          MON_IDLE: begin
            if (c && d == START && (lane == 0 || lane == 4)) start_frame(lane == 4);
            else if (c && d == IDLE) idle_run++;
            else if (c && d == ERROR) idle_run++;
            else tx_protocol_error($sformatf("byte %02h ctrl %0b outside a frame in lane %0d", d, c, lane));
          end
          MON_PREAMBLE: begin
            // an abort can replace the word that carries the end of the preamble
            if (c && d == ERROR) begin
              finish_frame(FRAME_ERROR_END);
              mon_state = MON_ERROR;
            end else if (c || d != ((preamble_left == 0) ? 8'hd5 : 8'h55)) begin
              tx_protocol_error("bad preamble or SFD");
              cur.data = {};
              finish_frame(FRAME_BAD_PREAMBLE);
            end else if (preamble_left == 0) mon_state = MON_FRAME;
            else preamble_left--;
          end
          MON_FRAME: begin
            if (!c) cur.data.push_back(d);
            else if (d == TERM) finish_frame(FRAME_GOOD);
            else if (d == ERROR) begin
              finish_frame(FRAME_ERROR_END);
              mon_state = MON_ERROR;
            end
            else begin
              finish_frame(FRAME_UNTERMINATED);
              tx_protocol_error("frame ended without /T/ or /E/");
              if (d == START && (lane == 0 || lane == 4)) start_frame(lane == 4);
            end
          end
          MON_ERROR: begin
            if (c && d == TERM) begin
              cur.end_edge = edge_count;
              mon_state = MON_IDLE;
              idle_run = 1;
            end
            else if (!c || d != ERROR) tx_protocol_error("aborted frame continues after /E/");
          end
          default: mon_state = MON_IDLE;
        endcase
      end
    end
  end

  // RECEIVE DRIVER

  // lane_mode 0: lane 0 starts only, 1: lane 4 only, 2: earliest lane after the gap
  int      lane_mode = 2;
  int      rx_ipg    = 12;
  bytes_t  rx_queue[$];
  bit      rx_corrupt_fcs[$];
  bit      rx_error_end[$];
  int      rx_error_at[$];    // frame byte sent as /E/, FCS bytes counted, or -1
  int      rx_sent;
  bit      rx_pad    = 1'b1;   // 0 sends frames under 60 bytes as they are (runts)

  bit [7:0] stream_byte[$];
  bit       stream_ctrl[$];

  function automatic void send_frame(bytes_t frame, bit corrupt_fcs = 1'b0, bit error_end = 1'b0,
                                     int error_at = -1);
    rx_queue.push_back(frame);
    rx_corrupt_fcs.push_back(corrupt_fcs);
    rx_error_end.push_back(error_end);
    rx_error_at.push_back(error_at);
  endfunction

  function automatic void push_lane(bit c, bit [7:0] d);
    stream_ctrl.push_back(c);
    stream_byte.push_back(d);
  endfunction

  // Serializes the next frame behind the gap, with /S/ on a legal lane
  function automatic void load_frame();
    bytes_t f;
    bit [31:0] fcs;
    bit corrupt, error_end;
    int error_at;
    f = rx_queue.pop_front();
    corrupt = rx_corrupt_fcs.pop_front();
    error_end = rx_error_end.pop_front();
    error_at = rx_error_at.pop_front();
    while (rx_pad && f.size() < 60) f.push_back(8'h00);
    if (rx_pcap != null) rx_pcap.write(f, edge_count);
    if (wire_pcap != null) wire_pcap.write(f, edge_count);
    fcs = link_crc(f, f.size());
    if (corrupt) fcs = ~fcs;
    for (int i = 0; i < 4; i++) f.push_back(fcs[8*i+:8]);
    repeat (rx_ipg) push_lane(1'b1, IDLE);
    while ((stream_byte.size() % 4) != 0 ||
           (lane_mode == 0 && (stream_byte.size() % 8) != 0) ||
           (lane_mode == 1 && (stream_byte.size() % 8) != 4))
      push_lane(1'b1, IDLE);
    push_lane(1'b1, START);
    repeat (6) push_lane(1'b0, 8'h55);
    push_lane(1'b0, 8'hd5);
    foreach (f[i])
      if (i == error_at) push_lane(1'b1, ERROR);
      else push_lane(1'b0, f[i]);
    if (error_end) begin
      push_lane(1'b1, ERROR);
      while ((stream_byte.size() % 8) != 0) push_lane(1'b1, ERROR);
    end
    push_lane(1'b1, TERM);
    rx_sent++;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rx_data <= {8{IDLE}};
      rx_ctrl <= 8'hff;
    end else begin
      logic [63:0] d;
      logic [7:0] c;
      if (stream_byte.size() < 8 && rx_queue.size() > 0) load_frame();
      for (int lane = 0; lane < 8; lane++) begin
        if (stream_byte.size() > 0) begin
          d[8*lane+:8] = stream_byte.pop_front();
          c[lane] = stream_ctrl.pop_front();
        end else begin
          d[8*lane+:8] = IDLE;
          c[lane] = 1'b1;
        end
      end
      rx_data <= d;
      rx_ctrl <= c;
    end
  end

  function automatic bit rx_idle();
    return rx_queue.size() == 0 && stream_byte.size() == 0;
  endfunction

endmodule
