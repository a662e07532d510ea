package mst_strat_pkg;

  class mst_strat_beat;
    bit [1:0]  op;
    bit [1:0]  tag;
    bit [5:0]  session;
    bit [2:0]  template_id;
    bit [1:0]  field;
    bit [63:0] value;
    bit        commit;
    bit        abort;
    longint    at_edge;         // 0 for as soon as possible
    longint    accepted_edge = -1;
    int        order_id = -1;   // set by the scoreboard for an ARM
    int        arm_serial = -1; // the same, counted over the whole run

    function new(bit [1:0] op = 0, bit [1:0] tag = 0, longint at_edge = 0);
      this.op = op;
      this.tag = tag;
      this.at_edge = at_edge;
    endfunction
  endclass

  typedef struct {
    bit [1:0]  tag;
    bit [15:0] order_id;
    bit [5:0]  session;
    bit [3:0]  code;
    longint    at_edge;         // edge that loaded the beat
  } strat_status_t;

endpackage
