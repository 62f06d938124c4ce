module dpk_model_proto;
`include "dpk_tb_model.svh"
`include "fault/top_fault_model.svh"
endmodule
