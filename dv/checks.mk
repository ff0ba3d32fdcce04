# =============================================================================
# dv/checks.mk : script checks run by make test
# =============================================================================
# Each check is a name in CHECKS and a command in CHECK_CMD_<name>, run from
# the repository root. It passes when the command exits 0.
CHECKS := schedule regs dec_core_vectors model_vs_py3gpp tb_vectors model_soft_buffer model_layer_term model_stored model_trace

CHECK_CMD_schedule := python3 scripts/check_schedule.py
CHECK_CMD_regs := python3 scripts/check_regs.py
CHECK_CMD_dec_core_vectors := python3 dv/tests/cases/dec_core/gen_dec_core.py --check
CHECK_CMD_model_vs_py3gpp := python3 dv/tests/cases/gen_cases.py --check
CHECK_CMD_tb_vectors := python3 dv/tests/cases/gen_tb_cases.py --check
CHECK_CMD_model_soft_buffer := python3 dv/model/check_soft_buffer.py
CHECK_CMD_model_layer_term := python3 dv/model/check_layer_term.py
CHECK_CMD_model_stored := python3 dv/model/check_stored.py
CHECK_CMD_model_trace := python3 dv/model/check_trace.py
