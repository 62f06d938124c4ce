`DPK_TEST("top_regs_collide", test_regs_collide())
`DPK_TEST("top_check_order", test_check_order())
`DPK_TEST("top_entropy_err", test_entropy_err())
`DPK_TEST("top_doorbell_race", test_doorbell_race())
