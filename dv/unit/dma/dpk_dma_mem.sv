module dpk_dma_mem #(
    parameter int unsigned Words = 16384
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        axi_awvalid_i,
    output logic        axi_awready_o,
    input  logic [ 3:0] axi_awid_i,
    input  logic [31:0] axi_awaddr_i,
    input  logic [ 7:0] axi_awlen_i,
    input  logic        axi_wvalid_i,
    output logic        axi_wready_o,
    input  logic [63:0] axi_wdata_i,
    input  logic [ 7:0] axi_wstrb_i,
    input  logic        axi_wlast_i,
    output logic        axi_bvalid_o,
    input  logic        axi_bready_i,
    output logic [ 3:0] axi_bid_o,
    output logic [ 1:0] axi_bresp_o,
    input  logic        axi_arvalid_i,
    output logic        axi_arready_o,
    input  logic [ 3:0] axi_arid_i,
    input  logic [31:0] axi_araddr_i,
    input  logic [ 7:0] axi_arlen_i,
    output logic        axi_rvalid_o,
    input  logic        axi_rready_i,
    output logic [ 3:0] axi_rid_o,
    output logic [63:0] axi_rdata_o,
    output logic [ 1:0] axi_rresp_o,
    output logic        axi_rlast_o
);

  typedef struct {
    logic [3:0]  id;
    int unsigned word;
    int unsigned len;
    int unsigned beat;
    logic [1:0]  resp;
    longint      due;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } wbeat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
    longint     due;
  } bresp_t;

  // contents and injected faults, set by the testbench
  logic [63:0] mem[Words];
  logic [1:0] fault[Words];

  // stall percentages and response delay, zero for a zero-wait memory
  int unsigned stall_pct;
  int unsigned b_delay_max;
  int unsigned r_latency;

  // traffic counters
  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned r_count;
  int unsigned w_count;
  int unsigned b_count;

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  longint now;

  localparam int unsigned IndexW = $clog2(Words);

  initial begin
    stall_pct = 0;
    b_delay_max = 0;
    r_latency = 0;
    ar_count = 0;
    aw_count = 0;
    r_count = 0;
    w_count = 0;
    b_count = 0;
    now = 0;
  end

  function automatic bit stall();
    return (stall_pct != 0) && (($urandom % 100) < stall_pct);
  endfunction

  function automatic int unsigned word_of(input logic [31:0] addr);
    if ((addr >> 3) >= Words) $fatal(1, "dpk_dma_mem: address %h outside the model", addr);
    return int'(addr >> 3);
  endfunction

  function automatic bit busy();
    return (reads.size() != 0) || (writes.size() != 0) || (wbeats.size() != 0) ||
        (bresps.size() != 0) || axi_rvalid_o || axi_bvalid_o;
  endfunction

  // picks the oldest entry of a randomly chosen ID, so different IDs interleave
  function automatic int pick_read();
    int candidates[$];
    bit seen[16];
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= now) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_bresp();
    int candidates[$];
    bit seen[16];
    foreach (bresps[i]) begin
      if (!seen[bresps[i].id]) begin
        seen[bresps[i].id] = 1'b1;
        if (bresps[i].due <= now) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      axi_awready_o <= 1'b0;
      axi_wready_o <= 1'b0;
      axi_arready_o <= 1'b0;
      axi_rvalid_o <= 1'b0;
      axi_rid_o <= '0;
      axi_rdata_o <= '0;
      axi_rresp_o <= '0;
      axi_rlast_o <= 1'b0;
      axi_bvalid_o <= 1'b0;
      axi_bid_o <= '0;
      axi_bresp_o <= '0;
    end else begin
      now++;

      // address channels
      if (axi_arvalid_i && axi_arready_o) begin
        reads.push_back('{id: axi_arid_i, word: word_of(axi_araddr_i), len: 32'(axi_arlen_i),
                        beat: 0, resp: 2'b00, due: now + longint'(r_latency)});
        ar_count++;
      end
      if (axi_awvalid_i && axi_awready_o) begin
        writes.push_back('{id: axi_awid_i, word: word_of(axi_awaddr_i), len: 32'(axi_awlen_i),
                         beat: 0, resp: 2'b00, due: now});
        aw_count++;
      end
      if (axi_wvalid_i && axi_wready_o) begin
        wbeats.push_back('{data: axi_wdata_i, strb: axi_wstrb_i, last: axi_wlast_i});
        w_count++;
      end

      // write beats land once their address has arrived
      while ((writes.size() != 0) && (wbeats.size() != 0)) begin
        wbeat_t beat;
        logic [IndexW-1:0] word;
        beat = wbeats.pop_front();
        word = IndexW'(writes[0].word + writes[0].beat);
        if (fault[word] != 2'b00) begin
          writes[0].resp = fault[word];
        end else begin
          for (int b = 0; b < 8; b++) begin
            if (beat.strb[b]) mem[word][8*b+:8] = beat.data[8*b+:8];
          end
        end
        if (beat.last != (writes[0].beat == writes[0].len)) begin
          $fatal(1, "dpk_dma_mem: WLAST on beat %0d of a %0d-beat burst", writes[0].beat,
                 writes[0].len + 1);
        end
        if (beat.last) begin
          int unsigned delay;
          delay = (b_delay_max != 0) ? ($urandom % (b_delay_max + 1)) : 0;
          bresps.push_back('{id: writes[0].id, resp: writes[0].resp, due: now + longint'(delay)
                           });
          void'(writes.pop_front());
        end else begin
          writes[0].beat++;
        end
      end

      // read data
      if (axi_rvalid_o && axi_rready_i) r_count++;
      if (!axi_rvalid_o || axi_rready_i) begin
        int pick;
        pick = stall() ? -1 : pick_read();
        if (pick >= 0) begin
          logic [IndexW-1:0] word;
          word = IndexW'(reads[pick].word + reads[pick].beat);
          axi_rvalid_o <= 1'b1;
          axi_rid_o <= reads[pick].id;
          axi_rresp_o <= fault[word];
          axi_rdata_o <= (fault[word] != 2'b00) ? 64'hdead_beef_dead_beef : mem[word];
          axi_rlast_o <= (reads[pick].beat == reads[pick].len);
          if (reads[pick].beat == reads[pick].len) reads.delete(pick);
          else reads[pick].beat++;
        end else begin
          axi_rvalid_o <= 1'b0;
          axi_rdata_o  <= 'x;
          axi_rlast_o  <= 1'bx;
        end
      end

      // write responses
      if (axi_bvalid_o && axi_bready_i) b_count++;
      if (!axi_bvalid_o || axi_bready_i) begin
        int pick;
        pick = stall() ? -1 : pick_bresp();
        if (pick >= 0) begin
          axi_bvalid_o <= 1'b1;
          axi_bid_o <= bresps[pick].id;
          axi_bresp_o <= bresps[pick].resp;
          bresps.delete(pick);
        end else begin
          axi_bvalid_o <= 1'b0;
        end
      end

      axi_arready_o <= !stall();
      axi_awready_o <= !stall();
      axi_wready_o  <= !stall();
    end
  end

endmodule
