`DPK_TEST("top_weight_one_keygen", test_weight_one_keygen())
`DPK_TEST("top_weight_one_kem", test_weight_one_kem())
