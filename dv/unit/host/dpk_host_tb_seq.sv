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
    output logic                   ready_o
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

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic clear_outputs();
    done_o   <= 1'b0;
    status_o <= StOk;
    ready_o  <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic job();
    int unsigned left;
    dpk_status_e status;
    logic stop;
    busy = 1'b1;
    ready_o <= 1'b0;
    left   = run_cycles;
    status = result;
    stop   = 1'b0;
    while (left != 0) begin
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
    end
    done_o   <= 1'b1;
    status_o <= status;
    @(posedge clk_i);
    if (abort_i) $error("abort after the job ended");
    done_o   <= 1'b0;
    status_o <= StOk;
    repeat (settle_cycles) @(posedge clk_i);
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
        job();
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
