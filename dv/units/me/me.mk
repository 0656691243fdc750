# =============================================================================
# me.mk : motion estimation unit tests
# =============================================================================

TESTS += me_win me_win_slow me_win_narrow

# 200x136: four strips, three SB rows, the last strip 8 pixels wide
me_win_FILES := dv/units/me/tb_me_win.f
me_win_TOP   := tb_me_win
me_win_ARGS  := +case=pan +width=200 +height=136
me_win_SEED  := 1

# 330x198 with long memory latency, stalls and slow window releases
me_win_slow_FILES := dv/units/me/tb_me_win.f
me_win_slow_TOP   := tb_me_win
me_win_slow_ARGS  := +case=slow +width=330 +height=198
me_win_slow_SEED  := 2

# 48x82: one strip per SB row, height 2 modulo 4
me_win_narrow_FILES := dv/units/me/tb_me_win.f
me_win_narrow_TOP   := tb_me_win
me_win_narrow_ARGS  := +case=pan +width=48 +height=82
me_win_narrow_SEED  := 3

TESTS += me_pan

# 192x128 with the source LAST moved by a known vector: every block of every
# reference finds its vector with a SAD of zero
me_pan_FILES := dv/units/me/tb_me.f
me_pan_TOP   := tb_me
me_pan_ARGS  := +width=192 +height=128
me_pan_SEED  := 1
