UNIT_TOP := tb_cfg
UNIT_TESTS := test_cfg test_cfg_err
