module dpk_host_key_count
  import dpk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  job_key_start_i,
    input dpk_desc_t             job_key_desc_i,
    input logic      [StrbW-1:0] dma_key_strb_i,
    input logic                  dma_key_share_i,
    input logic                  port_key_give_i,
    input logic                  port_key_share_i,

    output logic key_job_bad_o
);

  localparam int unsigned KeyBytes = KeyW / 8;
  localparam int unsigned BytesW = $clog2(KeyBytes + 1) + 1;
  localparam int unsigned BeatsW = 2;

  // descriptor fields read here
  logic unused_desc;
  assign unused_desc = ^{
    job_key_desc_i.lanes_log2, job_key_desc_i.hiding, job_key_desc_i.supplied, job_key_desc_i.tag,
    job_key_desc_i.param_addr, job_key_desc_i.ek_addr, job_key_desc_i.dk0_addr,
    job_key_desc_i.dk1_addr, job_key_desc_i.ct_addr, job_key_desc_i.key0_addr,
    job_key_desc_i.key1_addr, job_key_desc_i.supp_addr
  };

  function automatic logic [3:0] strb_bytes(input logic [StrbW-1:0] strb);
    logic [3:0] bytes;
    bytes = '0;
    for (int b = 0; b < StrbW; b++) bytes = bytes + 4'(strb[b]);
    return bytes;
  endfunction

  // key bytes written and key port beats taken, per share, saturating
  logic [1:0][BytesW-1:0] mem_bytes_q;
  logic [1:0][BeatsW-1:0] port_beats_q;
  logic [3:0] beat_bytes;
  logic mem_take, count_en;

  assign beat_bytes = strb_bytes(dma_key_strb_i);
  assign mem_take   = beat_bytes != '0;
  assign count_en   = job_key_start_i || mem_take || port_key_give_i;

  for (genvar s = 0; s < 2; s++) begin : g_share
    logic mem_add, port_add;
    logic [BytesW:0] mem_sum;

    assign mem_add  = mem_take && (dma_key_share_i == 1'(s));
    assign port_add = port_key_give_i && (port_key_share_i == 1'(s));
    assign mem_sum  = (BytesW + 1)'(mem_bytes_q[s]) + (BytesW + 1)'(beat_bytes);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_bytes_q[s]  <= '0;
        port_beats_q[s] <= '0;
      end else if (count_en) begin
        if (job_key_start_i) begin
          mem_bytes_q[s]  <= '0;
          port_beats_q[s] <= '0;
        end else begin
          if (mem_add) mem_bytes_q[s] <= mem_sum[BytesW] ? '1 : mem_sum[BytesW-1:0];
          if (port_add) port_beats_q[s] <= port_beats_q[s] + BeatsW'(port_beats_q[s] != '1);
        end
      end
    end
  end

  // what the descriptor asked for; key generation delivers no key
  logic kem, want_mem, want_port;
  logic [BytesW-1:0] mem_expect;
  logic [BeatsW-1:0] port_expect;

  assign kem = (job_key_desc_i.opcode == OpEncaps) || (job_key_desc_i.opcode == OpDecaps);
  assign want_mem = kem && job_key_desc_i.key_mem;
  assign want_port = kem && job_key_desc_i.key_port;
  assign mem_expect = want_mem ? BytesW'(KeyBytes) : '0;
  assign port_expect = want_port ? BeatsW'(1) : '0;

  assign key_job_bad_o = (mem_bytes_q[0] != mem_expect) || (mem_bytes_q[1] != mem_expect)
      || (port_beats_q[0] != port_expect) || (port_beats_q[1] != port_expect);

endmodule
