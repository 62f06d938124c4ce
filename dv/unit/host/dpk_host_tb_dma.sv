module dpk_host_tb_dma
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alarm_i,
    input logic owner_i,

    input  logic               cmd_valid_i,
    input  dpk_dma_cmd_t       cmd_i,
    output logic               cmd_ready_o,
    output logic               done_o,
    output logic         [1:0] err_o,
    input  dpk_window_t        window_i,

    output dpk_strm_t rd_strm_o,
    input  logic      rd_ready_i,
    input  dpk_strm_t wr_strm_i,
    output logic      wr_ready_o
);

  typedef struct {
    longint      offered;
    longint      cycle;
    logic        write;
    logic [31:0] addr;
    int          bytes;
    logic        check;
    logic [31:0] base;
    logic [31:0] limit;
    logic [1:0]  err;
    logic        drained;
  } command_t;

  // memory and knobs
  logic [63:0] mem[logic [31:0]];
  command_t log_q[$];
  longint cycle;
  int unsigned ready_pct = 70;
  int unsigned data_pct = 80;
  int unsigned extra_latency = 0;
  logic [31:0] bus_err_lo = '1;
  logic [31:0] bus_err_hi = '1;

  function automatic logic [63:0] read_word(input logic [31:0] addr);
    if (addr[2:0] != 3'b000) $error("unaligned read at %h", addr);
    return mem.exists(addr) ? mem[addr] : 64'd0;
  endfunction

  function automatic void write_word(input logic [31:0] addr, input logic [63:0] data);
    if (addr[2:0] != 3'b000) $error("unaligned write at %h", addr);
    mem[addr] = data;
  endfunction

  function automatic logic bus_error(input logic [31:0] addr);
    return addr >= bus_err_lo && addr < bus_err_hi;
  endfunction

  function automatic logic window_ok(input command_t command);
    longint first, stop;
    first = longint'(command.addr);
    stop  = first + longint'(command.bytes);
    return first >= longint'(command.base) && stop <= longint'(command.limit);
  endfunction

  // first cycle of the command on offer
  longint offered;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle   <= 0;
      offered <= -1;
    end else begin
      cycle <= cycle + 1;
      if (!cmd_valid_i || cmd_ready_o) offered <= -1;
      else if (offered < 0) offered <= cycle;
    end
  end

  task automatic clear_outputs();
    cmd_ready_o <= 1'b0;
    done_o <= 1'b0;
    err_o <= 2'b00;
    rd_strm_o <= '0;
    wr_ready_o <= 1'b0;
  endtask

  task automatic respond(input logic [1:0] err);
    repeat (1 + $urandom_range(2) + extra_latency) @(posedge clk_i);
    done_o <= 1'b1;
    err_o  <= err;
    @(posedge clk_i);
    done_o <= 1'b0;
    err_o  <= 2'b00;
  endtask

  task automatic serve_read(input command_t command);
    logic err_bus;
    int   words;
    err_bus = 1'b0;
    words   = (command.bytes + 7) / 8;
    if (command.check && !window_ok(command)) begin
      log_q[$].err = 2'b10;
      respond(2'b10);
      return;
    end
    repeat (extra_latency) @(posedge clk_i);
    // one assignment of the stream per cycle keeps every simulator in step
    for (int w = 0; w < words; w++) begin
      while ($urandom_range(
          99
      ) >= data_pct) begin
        rd_strm_o <= '0;
        @(posedge clk_i);
      end
      err_bus |= bus_error(command.addr + 32'(8 * w));
      rd_strm_o <= '{
          valid: 1'b1,
          last: w == words - 1,
          strb: 8'hFF,
          data: read_word(command.addr + 32'(8 * w))
      };
      do @(posedge clk_i); while (!rd_ready_i);
    end
    rd_strm_o <= '0;
    log_q[$].err = {1'b0, err_bus};
    respond({1'b0, err_bus});
  endtask

  task automatic serve_write(input command_t command);
    logic err_bus;
    logic [63:0] data[$];
    int words;
    err_bus = 1'b0;
    words   = (command.bytes + 7) / 8;
    while (data.size() < words) begin
      wr_ready_o <= $urandom_range(99) < data_pct;
      @(posedge clk_i);
      if (wr_strm_i.valid && wr_ready_o) begin
        if (wr_strm_i.strb != 8'hFF) $error("write strobes %h", wr_strm_i.strb);
        if (wr_strm_i.last != (data.size() == words - 1)) $error("write last misplaced");
        data.push_back(wr_strm_i.data);
      end
    end
    wr_ready_o <= 1'b0;
    repeat (2 + extra_latency) @(posedge clk_i);
    for (int w = 0; w < words; w++) err_bus |= bus_error(command.addr + 32'(8 * w));
    if (!err_bus) for (int w = 0; w < words; w++) write_word(command.addr + 32'(8 * w), data[w]);
    log_q[$].err = {1'b0, err_bus};
    respond({1'b0, err_bus});
  endtask

  // like the engine, an alarm drops every command in flight without a done and refuses new ones
  // until a few cycles after it falls
  int unsigned quiet;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) quiet <= 0;
    else if (alarm_i) quiet <= 4;
    else if (quiet != 0) quiet <= quiet - 1;
  end

  task automatic run();
    command_t command;
    forever begin
      cmd_ready_o <= !alarm_i && quiet == 0 && $urandom_range(99) < ready_pct;
      @(posedge clk_i);
      if (cmd_valid_i && cmd_ready_o) begin
        cmd_ready_o <= 1'b0;
        if (!owner_i) $error("command while the host does not own the engine");
        if (cmd_i.share != 1'b0) $error("host command in share 1");
        if (cmd_i.key) $error("host command marked as a key write");
        command = '{
            offered: offered < 0 ? cycle : offered,
            cycle: cycle,
            write: cmd_i.write,
            addr: cmd_i.addr,
            bytes: int'(cmd_i.bytes),
            check: window_i.check,
            base: window_i.base,
            limit: window_i.limit,
            err: 2'b00,
            drained: 1'b0
        };
        log_q.push_back(command);
        fork
          if (command.write) serve_write(command);
          else serve_read(command);
          @(posedge clk_i iff alarm_i) log_q[$].drained = 1'b1;
        join_any
        disable fork;
        if (log_q[$].drained) begin
          done_o <= 1'b0;
          err_o <= 2'b00;
          rd_strm_o <= '0;
          wr_ready_o <= 1'b0;
        end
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

  // a record write is never offered while the alarm is seen
  logic pending_q, alarm_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      alarm_q   <= 1'b0;
    end else begin
      if (cmd_valid_i && cmd_i.write && !pending_q && alarm_q)
        $error("record write offered during the alarm");
      pending_q <= cmd_valid_i && !cmd_ready_o;
      alarm_q   <= alarm_i;
    end
  end

  // completion data only while the host owns the engine
  always @(posedge clk_i) begin
    if (rst_ni && wr_strm_i.valid && !owner_i) $error("completion data while not owner");
  end

endmodule
