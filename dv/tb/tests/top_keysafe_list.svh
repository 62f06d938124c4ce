`DPK_TEST("top_key_zero", test_key_zero())
`DPK_TEST("top_key_clear", test_key_clear())
`DPK_TEST("top_cmp_stop", test_cmp_stop())
`DPK_TEST("top_key_status", test_key_status())
