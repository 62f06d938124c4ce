module dpk_host_tb_seq
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alarm_i,

    input  logic                   start_i,
    input  dpk_desc_t              desc_i,
    input  dpk_param_t             param_i,
    input  logic        [CtxW-1:0] ctx_i,
    input  logic                   abort_i,
    output logic                   done_o,
    output dpk_status_e            status_o,
    output logic                   ready_o,

    output logic [StrbW-1:0] key_strb_o,
    output logic             key_share_o,
    output logic             port_give_o,
    output logic             port_share_o
);

  typedef struct {
    longint          cycle;
    logic [CtxW-1:0] ctx;
    dpk_desc_t       desc;
    dpk_param_t      param;
  } start_t;

  // knobs and log
  start_t start_q[$];
  int unsigned zeroize_cycles = 60;
  int unsigned run_cycles = 40;
  int unsigned settle_cycles = 8;
  dpk_status_e result = StOk;
  logic hold = 1'b0;
  int unsigned aborts_seen = 0;
  logic busy;
  longint cycle;

  // key delivery per share: bytes to the key buffers and beats on the key port, where a negative
  // count delivers what the descriptor asks for
  int mem_bytes[2] = '{-1, -1};
  int port_beats[2] = '{-1, -1};
  int unsigned stray_bytes = 0;
  int unsigned mem_given[2];
  int unsigned port_given[2];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic clear_outputs();
    done_o   <= 1'b0;
    status_o <= StOk;
    ready_o  <= 1'b0;
    clear_keys();
    busy = 1'b0;
  endtask

  task automatic clear_keys();
    key_strb_o   <= '0;
    key_share_o  <= 1'b0;
    port_give_o  <= 1'b0;
    port_share_o <= 1'b0;
  endtask

  function automatic logic [StrbW-1:0] strobe_of(input int unsigned bytes, input logic high);
    logic [StrbW-1:0] strb;
    int unsigned placed;
    strb = '0;
    if ($urandom_range(3) == 0) begin
      placed = 0;
      while (placed < bytes) begin
        int unsigned lane;
        lane = $urandom_range(StrbW - 1);
        if (!strb[lane]) begin
          strb[lane] = 1'b1;
          placed++;
        end
      end
    end else begin
      for (int b = 0; b < int'(bytes); b++) strb[high ? StrbW-1-b : b] = 1'b1;
    end
    return strb;
  endfunction

  // beats of one key buffer write: a partial head, full words, a partial tail and now and then a
  // beat without strobes
  function automatic void key_beats(input int unsigned bytes, input logic share,
                                    ref logic [StrbW:0] beats[$]);
    int unsigned left, head;
    left = bytes;
    if (left > StrbW && $urandom_range(1) == 1) begin
      head = $urandom_range(StrbW - 1, 1);
      beats.push_back({share, strobe_of(head, 1'b1)});
      left -= head;
    end
    while (left != 0) begin
      int unsigned take;
      take = (left < StrbW) ? left : StrbW;
      beats.push_back({share, strobe_of(take, 1'b0)});
      left -= take;
      if ($urandom_range(7) == 0) beats.push_back({share, {StrbW{1'b0}}});
    end
  endfunction

  // what the descriptor asks for, or what the knobs say
  function automatic int unsigned mem_want(input dpk_desc_t desc, input int s);
    if (mem_bytes[s] >= 0) return mem_bytes[s];
    return (desc.opcode inside {OpEncaps, OpDecaps} && desc.key_mem) ? 32 : 0;
  endfunction

  function automatic int unsigned port_want(input dpk_desc_t desc, input int s);
    if (port_beats[s] >= 0) return port_beats[s];
    return (desc.opcode inside {OpEncaps, OpDecaps} && desc.key_port) ? 1 : 0;
  endfunction

  task automatic job(input dpk_desc_t desc);
    int unsigned left;
    dpk_status_e status;
    logic stop;
    logic [StrbW:0] mem_q[2][$];
    logic port_q[$];
    logic [StrbW:0] stray_q[$];
    busy = 1'b1;
    ready_o <= 1'b0;
    left   = run_cycles;
    status = result;
    stop   = 1'b0;

    // key words of both shares, the shares' buffer writes mixed beat by beat
    for (int s = 0; s < 2; s++) begin
      key_beats(mem_want(desc, s), 1'(s), mem_q[s]);
      repeat (port_want(desc, s)) port_q.push_back(1'(s));
      mem_given[s]  = 0;
      port_given[s] = 0;
    end
    key_beats(stray_bytes, 1'($urandom_range(1)), stray_q);

    // every key beat lands at least a cycle before the done, unless the job stops
    while (left != 0) begin
      int unsigned mem_left;
      @(posedge clk_i);
      if (abort_i && !stop) begin
        aborts_seen++;
        status = StAbort;
        stop   = 1'b1;
        left   = 4;
      end
      if (alarm_i && (!stop || status != StAlarm)) begin
        status = StAlarm;
        stop   = 1'b1;
        left   = 40;
      end
      left--;
      mem_left = mem_q[0].size() + mem_q[1].size();
      clear_keys();
      if (!stop && left != 0) begin
        if (mem_left != 0 && (mem_left >= left || $urandom_range(99) < 60)) begin
          int s;
          if (mem_q[0].size() == 0) s = 1;
          else if (mem_q[1].size() == 0) s = 0;
          else s = $urandom_range(1);
          key_strb_o  <= mem_q[s][0][StrbW-1:0];
          key_share_o <= mem_q[s][0][StrbW];
          mem_given[s] += $countones(mem_q[s][0][StrbW-1:0]);
          void'(mem_q[s].pop_front());
        end
        if (port_q.size() != 0 && (port_q.size() >= left || $urandom_range(99) < 30)) begin
          port_give_o  <= 1'b1;
          port_share_o <= port_q[0];
          port_given[port_q[0]]++;
          void'(port_q.pop_front());
        end
      end
    end
    clear_keys();
    done_o   <= 1'b1;
    status_o <= status;
    @(posedge clk_i);
    if (abort_i) $error("abort after the job ended");
    done_o   <= 1'b0;
    status_o <= StOk;

    // stray key bytes after the done count for no job
    for (int c = 0; c < int'(settle_cycles); c++) begin
      clear_keys();
      if (stray_q.size() != 0) begin
        key_strb_o  <= stray_q[0][StrbW-1:0];
        key_share_o <= stray_q[0][StrbW];
        void'(stray_q.pop_front());
      end
      @(posedge clk_i);
    end
    clear_keys();
    busy = 1'b0;
  endtask

  task automatic run();
    repeat (zeroize_cycles) @(posedge clk_i);
    forever begin
      ready_o <= !hold && !busy;
      @(posedge clk_i);
      if (abort_i) $error("abort without a job");
      if (start_i) begin
        if (!ready_o) $error("start while not ready");
        start_q.push_back('{cycle: cycle, ctx: ctx_i, desc: desc_i, param: param_i});
        job(desc_i);
      end
    end
  endtask

  initial begin
    clear_outputs();
    forever begin
      wait (rst_ni);
      fork
        run();
        @(negedge rst_ni);
      join_any
      disable fork;
      clear_outputs();
    end
  end

endmodule
