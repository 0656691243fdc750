TESTS += prob_ctx
prob_ctx_FILES := dv/units/prob/tb_prob_ctx.f
prob_ctx_TOP   := tb_prob_ctx
prob_ctx_CSRC  := dv/units/prob/prob_ref.cc
prob_ctx_SEED  := 1

TESTS += prob_adapt
prob_adapt_FILES := dv/units/prob/tb_prob_adapt.f
prob_adapt_TOP   := tb_prob_adapt
prob_adapt_CSRC  := dv/units/prob/prob_ref.cc dv/units/prob/prob_end_ref.cc
prob_adapt_SEED  := 1
TESTS += prob_cost
prob_cost_FILES := dv/units/prob/tb_prob_cost.f
prob_cost_TOP   := tb_prob_cost
prob_cost_CSRC  := dv/units/prob/prob_cost_ref.cc
prob_cost_SEED  := 3
