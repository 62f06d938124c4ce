module dpk_model_proto;
`include "dpk_tb_model.svh"
endmodule
