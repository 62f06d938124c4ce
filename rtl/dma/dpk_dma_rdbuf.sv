module dpk_dma_rdbuf
  import dpk_pkg::*;
  import dpk_dma_pkg::*;
#(
    parameter  int unsigned Depth = RdBufDepth,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic                         wipe_i,
    input  logic                         sweep_start_i,
    // capture side
    input  logic                         in_valid_i,
    input  dpk_dma_word_t                in_word_i,
    // stream side
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output dpk_dma_word_t                out_word_o,
    // occupancy
    output logic          [RdCountW-1:0] ram_count_o,
    output logic          [RdCountW-1:0] count_o,
    output logic                         sweep_o
);

  localparam int unsigned OutCountW = $clog2(RdOutDepth + 1);
  localparam int unsigned FrameW = $bits(dpk_dma_frame_t);

  // ram pointers and count
  logic [AddrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [RdCountW-1:0] ram_count_q;
  logic ram_push, ram_pop, ram_en;

  // zero sweep of the data ram
  logic sweep_q;
  logic [AddrW-1:0] sweep_ptr_q;
  logic sweep_last, sweep_en;

  // ram ports
  logic data_wr_cs, data_rd_cs;
  logic [AddrW-1:0] data_wr_addr, data_rd_addr;
  logic [WordW-1:0] data_wr_data, data_rd_data;
  dpk_dma_frame_t frame_in, frame_out;

  // output stage
  logic pending_q, pending_en;
  logic out_push, out_in_ready;
  logic [OutCountW-1:0] out_count;
  logic [WordW+FrameW-1:0] out_entry;
  dpk_dma_frame_t out_frame;

  assign ram_push = en_i && in_valid_i && !wipe_i;

  // a read is issued only when the output stage can take its word
  assign ram_pop = en_i && !wipe_i && !sweep_q && (ram_count_q != '0) &&
      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(pending_q) < (OutCountW + 1)'(RdOutDepth));

  assign ram_en = wipe_i || ram_push || ram_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
    end else if (en_i && ram_en) begin
      if (wipe_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        ram_count_q <= '0;
      end else begin
        if (ram_push) wr_ptr_q <= wr_ptr_q + 1'b1;
        if (ram_pop) rd_ptr_q <= rd_ptr_q + 1'b1;
        ram_count_q <= ram_count_q + RdCountW'(ram_push) - RdCountW'(ram_pop);
      end
    end
  end

  // a sweep writes zero over every data word, then reads one back so the macro's read register is
  // cleared as well
  assign sweep_last = (sweep_ptr_q == AddrW'(Depth - 1));
  assign sweep_en   = en_i && (sweep_start_i || sweep_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b0;
      sweep_ptr_q <= '0;
    end else if (sweep_en) begin
      if (sweep_start_i) begin
        sweep_q <= 1'b1;
        sweep_ptr_q <= '0;
      end else begin
        sweep_q <= !sweep_last;
        sweep_ptr_q <= sweep_last ? '0 : sweep_ptr_q + 1'b1;
      end
    end
  end

  assign data_wr_cs   = (en_i && sweep_q) || ram_push;
  assign data_wr_addr = sweep_q ? sweep_ptr_q : wr_ptr_q;
  assign data_wr_data = sweep_q ? '0 : in_word_i.data;
  assign data_rd_cs   = ram_pop || (en_i && sweep_q && sweep_last);
  assign data_rd_addr = sweep_q ? '0 : rd_ptr_q;

  dpk_ram_1r1w #(
      .Depth(Depth),
      .Width(WordW)
  ) u_data (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_cs_i  (data_rd_cs),
      .rd_addr_i(data_rd_addr),
      .rd_data_o(data_rd_data),
      .wr_cs_i  (data_wr_cs),
      .wr_addr_i(data_wr_addr),
      .wr_data_i(data_wr_data)
  );

  // framing of each word, public, kept beside the data
  assign frame_in = '{last: in_word_i.last, tail: tail_of(in_word_i.strb)};

  dpk_ram_1r1w #(
      .Depth(Depth),
      .Width(FrameW)
  ) u_frame (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_cs_i  (ram_pop),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(frame_out),
      .wr_cs_i  (ram_push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(frame_in)
  );

  // read data arrives one cycle after its read
  assign pending_en = en_i && (ram_pop || pending_q || wipe_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= 1'b0;
    else if (pending_en) pending_q <= ram_pop;
  end

  assign out_push = en_i && pending_q && !wipe_i;

  dpk_fifo #(
      .Depth(RdOutDepth),
      .Width(WordW + FrameW)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (en_i && wipe_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  ({frame_out, data_rd_data}),
      .out_valid_o(out_valid_o),
      .out_ready_i(en_i && out_ready_i),
      .out_data_o (out_entry),
      .count_o    (out_count)
  );

  assign out_frame = out_entry[WordW+:FrameW];
  assign out_word_o = '{
          last: out_frame.last,
          strb: out_frame.last ? last_strb_of(out_frame.tail) : {StrbW{1'b1}},
          data: out_entry[WordW-1:0]
      };

  assign ram_count_o = ram_count_q;
  assign count_o = ram_count_q + RdCountW'(pending_q) + RdCountW'(out_count);
  assign sweep_o = sweep_q;

  // the read condition keeps room for every pending word
  logic unused_ready;
  assign unused_ready = out_in_ready;

endmodule
