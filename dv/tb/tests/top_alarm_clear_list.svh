`DPK_TEST("top_alarm_clear", test_alarm_clear())
