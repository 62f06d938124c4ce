module dpk_cov_top
  import dpk_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            rst_n,
    input logic            alarm,
    input logic            host_seq_start,
    input dpk_desc_t       host_seq_desc,
    input dpk_param_t      host_seq_param,
    input logic            job_busy,
    input logic            zeroizing,
    input logic            mul_en,
    input logic            mul_setup,
    input logic            mul_sweep_end,
    input logic            s_axil_awvalid_i,
    input logic            s_axil_awready_o,
    input logic            s_axil_wvalid_i,
    input logic            s_axil_bvalid_o,
    input logic            s_axil_arvalid_i,
    input logic            s_axil_arready_o,
    input logic            s_axil_rvalid_o,
    input logic            m_axi_awvalid_o,
    input logic            m_axi_awready_i,
    input logic            m_axi_bvalid_i,
    input logic            m_axi_bready_o,
    input logic            m_axi_arvalid_o,
    input logic            m_axi_arready_i,
    input logic            m_axi_rvalid_i,
    input logic            m_axi_rready_o,
    input logic            m_axi_rlast_i,
    input logic            entropy_valid_i,
    input logic            entropy_ready_o,
    input logic            key_valid_o,
    input logic            key_ready_i
);

  // operation and parameter set of each job the sequencer starts
  typedef enum logic [2:0] {
    SetHqc1,
    SetHqc1w,
    SetHqc3,
    SetHqc3w,
    SetHqc5,
    SetHqc5w,
    SetOther
  } cov_set_e;

  function automatic cov_set_e set_of(input dpk_param_t param);
    unique case ({
      32'(param.n), 32'(param.omega)
    })
      {32'd17669, 32'd66} : return SetHqc1;
      {32'd17669, 32'd67} : return SetHqc1w;
      {32'd35851, 32'd100} : return SetHqc3;
      {32'd35851, 32'd101} : return SetHqc3w;
      {32'd57637, 32'd131} : return SetHqc5;
      {32'd57637, 32'd132} : return SetHqc5w;
      default: return SetOther;
    endcase
  endfunction

  logic [5:0] job_kind;
  assign job_kind = host_seq_start ? {1'b1, 2'(host_seq_desc.opcode), set_of(host_seq_param)} : '0;

  covergroup cg_job @(posedge clk_i);
    kind: coverpoint job_kind {
      bins keygen_hqc1 = {{1'b1, 2'(OpKeygen), SetHqc1}};
      bins keygen_hqc1w = {{1'b1, 2'(OpKeygen), SetHqc1w}};
      bins keygen_hqc3 = {{1'b1, 2'(OpKeygen), SetHqc3}};
      bins keygen_hqc3w = {{1'b1, 2'(OpKeygen), SetHqc3w}};
      bins keygen_hqc5 = {{1'b1, 2'(OpKeygen), SetHqc5}};
      bins keygen_hqc5w = {{1'b1, 2'(OpKeygen), SetHqc5w}};
      bins encaps_hqc1 = {{1'b1, 2'(OpEncaps), SetHqc1}};
      bins encaps_hqc1w = {{1'b1, 2'(OpEncaps), SetHqc1w}};
      bins encaps_hqc3 = {{1'b1, 2'(OpEncaps), SetHqc3}};
      bins encaps_hqc3w = {{1'b1, 2'(OpEncaps), SetHqc3w}};
      bins encaps_hqc5 = {{1'b1, 2'(OpEncaps), SetHqc5}};
      bins encaps_hqc5w = {{1'b1, 2'(OpEncaps), SetHqc5w}};
      bins decaps_hqc1 = {{1'b1, 2'(OpDecaps), SetHqc1}};
      bins decaps_hqc1w = {{1'b1, 2'(OpDecaps), SetHqc1w}};
      bins decaps_hqc3 = {{1'b1, 2'(OpDecaps), SetHqc3}};
      bins decaps_hqc3w = {{1'b1, 2'(OpDecaps), SetHqc3w}};
      bins decaps_hqc5 = {{1'b1, 2'(OpDecaps), SetHqc5}};
      bins decaps_hqc5w = {{1'b1, 2'(OpDecaps), SetHqc5w}};
    }
  endgroup

  cg_job u_cg_job = new();

  // a multiplier chunk between its setup and the end of its sweep
  logic in_sweep = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || !mul_en || mul_sweep_end) in_sweep <= 1'b0;
    else if (mul_setup) in_sweep <= 1'b1;
  end

  logic alarm_q = 1'b0;
  always_ff @(posedge clk_i) alarm_q <= alarm;

  cov_alarm_in_sweep : cover property (@(posedge clk_i) alarm && !alarm_q && in_sweep);
  cov_entropy_stall_in_sweep :
  cover property (@(posedge clk_i) rst_n && in_sweep && entropy_ready_o && !entropy_valid_i);

  // traffic in flight when rst_ni falls, from the cycle before
  int unsigned axi_writes = 0;
  int unsigned axi_reads = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_writes <= 0;
      axi_reads  <= 0;
    end else begin
      axi_writes <= axi_writes + 32'(m_axi_awvalid_o && m_axi_awready_i)
          - 32'(m_axi_bvalid_i && m_axi_bready_o);
      axi_reads <= axi_reads + 32'(m_axi_arvalid_o && m_axi_arready_i)
          - 32'(m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i);
    end
  end

  logic axil_write_open = 1'b0;
  logic axil_read_open = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axil_write_open <= 1'b0;
      axil_read_open  <= 1'b0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) axil_write_open <= 1'b1;
      else if (s_axil_bvalid_o) axil_write_open <= 1'b0;
      if (s_axil_arvalid_i && s_axil_arready_o) axil_read_open <= 1'b1;
      else if (s_axil_rvalid_o) axil_read_open <= 1'b0;
    end
  end

  typedef struct packed {
    logic job;
    logic zeroize;
    logic axil_write;
    logic axil_read;
    logic axi_write;
    logic axi_read;
    logic key;
    logic entropy;
  } cov_traffic_t;

  cov_traffic_t traffic_q = '0;
  logic rst_ni_q = 1'b0;
  logic reset_now;

  always_ff @(posedge clk_i) begin
    rst_ni_q <= rst_ni;
    traffic_q <= '{
        job: job_busy,
        zeroize: zeroizing,
        axil_write: axil_write_open || s_axil_bvalid_o,
        axil_read: axil_read_open || s_axil_rvalid_o,
        axi_write: axi_writes != 0,
        axi_read: axi_reads != 0,
        key: key_valid_o,
        entropy: entropy_ready_o
    };
  end

  assign reset_now = rst_ni_q && !rst_ni;

  cov_reset_in_job : cover property (@(posedge clk_i) reset_now && traffic_q.job);
  cov_reset_in_zeroize : cover property (@(posedge clk_i) reset_now && traffic_q.zeroize);
  cov_reset_axil_write : cover property (@(posedge clk_i) reset_now && traffic_q.axil_write);
  cov_reset_axil_read : cover property (@(posedge clk_i) reset_now && traffic_q.axil_read);
  cov_reset_axi_write : cover property (@(posedge clk_i) reset_now && traffic_q.axi_write);
  cov_reset_axi_read : cover property (@(posedge clk_i) reset_now && traffic_q.axi_read);
  cov_reset_key_beat : cover property (@(posedge clk_i) reset_now && traffic_q.key);
  cov_reset_entropy : cover property (@(posedge clk_i) reset_now && traffic_q.entropy);

  // requests presented in the first cycle after rst_ni rises
  logic first_cycle;
  assign first_cycle = rst_ni && !rst_ni_q;

  cov_first_aw : cover property (@(posedge clk_i) first_cycle && s_axil_awvalid_i);
  cov_first_w : cover property (@(posedge clk_i) first_cycle && s_axil_wvalid_i);
  cov_first_ar : cover property (@(posedge clk_i) first_cycle && s_axil_arvalid_i);
  cov_first_entropy : cover property (@(posedge clk_i) first_cycle && entropy_valid_i);
  cov_first_key_ready : cover property (@(posedge clk_i) first_cycle && key_ready_i);

endmodule

bind dpk_top dpk_cov_top u_cov_top (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_n           (rst_n),
    .alarm           (alarm),
    .host_seq_start  (host_seq_start),
    .host_seq_desc   (host_seq_desc),
    .host_seq_param  (host_seq_param),
    .job_busy        (u_host.job_regs_busy),
    .zeroizing       (u_seq.zeroizing),
    .mul_en          (seq_all_unit_en[UnitMul]),
    .mul_setup       (u_mul.u_ctrl.ctrl_setup_o),
    .mul_sweep_end   (u_mul.u_ctrl.ctrl_sweep_end_o),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .entropy_valid_i (entropy_valid_i),
    .entropy_ready_o (entropy_ready_o),
    .key_valid_o     (key_valid_o),
    .key_ready_i     (key_ready_i)
);
