`DPK_TEST("top_entropy_stall", test_entropy_stall())
`DPK_TEST("top_reseed_stall", test_reseed_stall())
`DPK_TEST("top_keygen_contexts", test_keygen_contexts())
