`DPK_SIM_TEST("kem_reject_std", test_kem_reject_twin("kg_param_hqc1_std"))
`DPK_SIM_TEST("kem_reject_hqc5_std", test_kem_reject_twin("kg_param_hqc5_std"))
`DPK_SIM_TEST("kem_interop", test_kem_interop())
`DPK_SIM_TEST("kem_interop_back", test_kem_interop_back())
