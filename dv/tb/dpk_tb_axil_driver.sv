module dpk_tb_axil_driver (
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        awvalid_o,
  input  logic        awready_i,
  output logic [11:0] awaddr_o,
  output logic [2:0]  awprot_o,
  output logic        wvalid_o,
  input  logic        wready_i,
  output logic [31:0] wdata_o,
  output logic [3:0]  wstrb_o,
  input  logic        bvalid_i,
  output logic        bready_o,
  input  logic [1:0]  bresp_i,
  output logic        arvalid_o,
  input  logic        arready_i,
  output logic [11:0] araddr_o,
  output logic [2:0]  arprot_o,
  input  logic        rvalid_i,
  output logic        rready_o,
  input  logic [31:0] rdata_i,
  input  logic [1:0]  rresp_i
);

  // 0 together, 1 address first, 2 data first, 3 random
  int unsigned order = 0;
  int unsigned ready_pct = 100;
  int unsigned timeout = 20000;
  bit aborted;

  // one server process runs every access, so the access code exists once
  int unsigned request_count = 0;
  int unsigned done_count = 0;
  bit request_write;
  bit request_now;
  logic [11:0] request_addr;
  logic [31:0] request_data;
  logic [3:0] request_strb;
  bit request_check;
  bit request_compare;
  logic [31:0] request_mask;
  string request_what;
  logic [31:0] reply_data;
  logic [1:0] reply_resp;
  int unsigned errors = 0;

  // the checks live here too, so each call site stays small
  initial begin
    forever begin
      wait (request_count != done_count);
      if (request_write) do_write(request_addr, request_data, reply_resp, request_strb, request_now);
      else do_read(request_addr, reply_data, reply_resp, request_now);
      if (request_check && !aborted && reply_resp !== 2'b00) begin
        errors++;
        $error("%s to 0x%03h answered %b", request_write ? "write" : "read", request_addr,
               reply_resp);
      end
      if (request_compare && !aborted && (reply_data & request_mask) !== (request_data & request_mask))
      begin
        errors++;
        $error("register 0x%03h %s reads 0x%08h, expected 0x%08h (mask 0x%08h)", request_addr,
               request_what, reply_data, request_data, request_mask);
      end
      done_count++;
    end
  end

  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, input bit now, input bit check, input bit compare,
                        input logic [31:0] mask, input string what, output logic [31:0] rdata,
                        output logic [1:0] resp);
    request_write = write;
    request_addr = addr;
    request_data = data;
    request_strb = strb;
    request_now = now;
    request_check = check;
    request_compare = compare;
    request_mask = mask;
    request_what = what;
    request_count++;
    wait (done_count == request_count);
    rdata = reply_data;
    resp = reply_resp;
  endtask

  task automatic write32(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF, input bit now = 1'b0);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, now, 1'b0, 1'b0, '0, "", unused, resp);
  endtask

  task automatic read32(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        input bit now = 1'b0);
    access(1'b0, addr, '0, '0, now, 1'b0, 1'b0, '0, "", data, resp);
  endtask

  initial begin
    awvalid_o = 1'b0;
    awaddr_o = '0;
    awprot_o = '0;
    wvalid_o = 1'b0;
    wdata_o = '0;
    wstrb_o = '0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    araddr_o = '0;
    arprot_o = '0;
    rready_o = 1'b0;
  end

  task automatic idle();
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    rready_o = 1'b0;
  endtask

  function automatic bit coin(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // signals change on the falling edge and are sampled on the rising edge
  task automatic do_write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF, input bit now = 1'b0);
    int unsigned mode;
    int unsigned lag;
    bit aw_done;
    bit w_done;
    int unsigned waited;
    mode = (order == 3) ? $urandom_range(2) : order;
    lag = $urandom_range(1, 3);
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    aborted = 1'b0;
    resp = 2'bxx;
    if (!now) @(negedge clk_i);
    awaddr_o = addr;
    awprot_o = 3'b000;
    wdata_o = data;
    wstrb_o = strb;
    awvalid_o = (mode != 2);
    wvalid_o = (mode != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        aborted = 1'b1;
        @(negedge clk_i);
        idle();
        return;
      end
      if (awvalid_o && awready_i) aw_done = 1'b1;
      if (wvalid_o && wready_i) w_done = 1'b1;
      @(negedge clk_i);
      if (aw_done) awvalid_o = 1'b0;
      if (w_done) wvalid_o = 1'b0;
      if (lag != 0) lag--;
      if (lag == 0) begin
        if (!aw_done) awvalid_o = 1'b1;
        if (!w_done) wvalid_o = 1'b1;
      end
      waited++;
      if (waited > timeout) $fatal(1, "axil write to 0x%03h got no address or data ready", addr);
    end
    waited = 0;
    bready_o = coin(ready_pct);
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        aborted = 1'b1;
        @(negedge clk_i);
        idle();
        return;
      end
      if (bvalid_i && bready_o) begin
        resp = bresp_i;
        break;
      end
      @(negedge clk_i);
      bready_o = coin(ready_pct);
      waited++;
      if (waited > timeout) $fatal(1, "axil write to 0x%03h got no response", addr);
    end
    @(negedge clk_i);
    bready_o = 1'b0;
  endtask

  task automatic do_read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        input bit now = 1'b0);
    int unsigned waited;
    waited = 0;
    aborted = 1'b0;
    data = 'x;
    resp = 2'bxx;
    if (!now) @(negedge clk_i);
    araddr_o = addr;
    arprot_o = 3'b000;
    arvalid_o = 1'b1;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        aborted = 1'b1;
        @(negedge clk_i);
        idle();
        return;
      end
      if (arready_i) break;
      waited++;
      if (waited > timeout) $fatal(1, "axil read of 0x%03h got no address ready", addr);
    end
    @(negedge clk_i);
    arvalid_o = 1'b0;
    rready_o = coin(ready_pct);
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        aborted = 1'b1;
        @(negedge clk_i);
        idle();
        return;
      end
      if (rvalid_i && rready_o) begin
        data = rdata_i;
        resp = rresp_i;
        break;
      end
      @(negedge clk_i);
      rready_o = coin(ready_pct);
      waited++;
      if (waited > timeout) $fatal(1, "axil read of 0x%03h got no data", addr);
    end
    @(negedge clk_i);
    rready_o = 1'b0;
  endtask

endmodule
