TESTS += unit_coin unit_coin_large

unit_coin_TOP       := mfb_coin
unit_coin_MODULE    := test_coin
unit_coin_DIR       := dv/unit/coin
unit_coin_BUILD     := small
unit_coin_SRCS      :=
unit_coin_VERILATOR := 1

unit_coin_large_TOP       := mfb_coin
unit_coin_large_MODULE    := test_coin
unit_coin_large_DIR       := dv/unit/coin
unit_coin_large_BUILD     := large
unit_coin_large_SRCS      :=
unit_coin_large_VERILATOR := 0
