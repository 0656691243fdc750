TESTS += prob_ctx
prob_ctx_FILES := dv/units/prob/tb_prob_ctx.f
prob_ctx_TOP   := tb_prob_ctx
prob_ctx_CSRC  := dv/units/prob/prob_ref.cc
prob_ctx_SEED  := 1

TESTS += prob_cost
prob_cost_FILES := dv/units/prob/tb_prob_cost.f
prob_cost_TOP   := tb_prob_cost
prob_cost_CSRC  := dv/units/prob/prob_cost_ref.cc
prob_cost_SEED  := 3
