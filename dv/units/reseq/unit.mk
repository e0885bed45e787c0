UNIT_TOP := tb_reseq
UNIT_TESTS := test_reseq test_copy_rate test_reseq_order test_reseq_resv
UNIT_SPLIT := 1
