rtl/keccak/dpk_keccak_pkg.sv
rtl/keccak/dpk_keccak_share.sv
rtl/keccak/dpk_keccak_chi.sv
rtl/keccak/dpk_keccak.sv
