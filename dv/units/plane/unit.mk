UNIT_TOP := tb_plane
UNIT_TESTS := test_plane
