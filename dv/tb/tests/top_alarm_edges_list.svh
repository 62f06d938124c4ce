`DPK_TEST("top_alarm_fetch", test_alarm_fetch())
`DPK_TEST("top_alarm_pulse", test_alarm_pulse())
`DPK_TEST("top_alarm_dma", test_alarm_dma())
