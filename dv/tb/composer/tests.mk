COMPOSER_FILES := rtl/composer/composer.f rtl/sim_macros.f dv/tb/composer/tb_yf_composer.sv

# The testbench's test process is one coroutine of about 66,000 lines of C++, which took the
# optimizing compiler over 10 minutes on a loaded machine. Unoptimized it builds in under a
# minute, and the longest test then runs in about 15 seconds.
COMPOSER_VERILATOR := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

TESTS                   += composer_formula
composer_formula_TOP   := tb_yf_composer
composer_formula_FILES := $(COMPOSER_FILES)
composer_formula_VERILATOR := $(COMPOSER_VERILATOR)
composer_formula_ARGS  := +test=formula +seed=1

TESTS                 += composer_start
composer_start_TOP   := tb_yf_composer
composer_start_FILES := $(COMPOSER_FILES)
composer_start_VERILATOR := $(COMPOSER_VERILATOR)
composer_start_ARGS  := +test=start +seed=2

TESTS                  += composer_commit
composer_commit_TOP   := tb_yf_composer
composer_commit_FILES := $(COMPOSER_FILES)
composer_commit_VERILATOR := $(COMPOSER_VERILATOR)
composer_commit_ARGS  := +test=commit +seed=3

TESTS                   += composer_residue
composer_residue_TOP   := tb_yf_composer
composer_residue_FILES := $(COMPOSER_FILES)
composer_residue_VERILATOR := $(COMPOSER_VERILATOR)
composer_residue_ARGS  := +test=residue +seed=4

TESTS                  += composer_record
composer_record_TOP   := tb_yf_composer
composer_record_FILES := $(COMPOSER_FILES)
composer_record_VERILATOR := $(COMPOSER_VERILATOR)
composer_record_ARGS  := +test=record +seed=5

TESTS                += composer_rate
composer_rate_TOP   := tb_yf_composer
composer_rate_FILES := $(COMPOSER_FILES)
composer_rate_VERILATOR := $(COMPOSER_VERILATOR)
composer_rate_ARGS  := +test=rate +seed=6

TESTS                    += composer_boundary
composer_boundary_TOP   := tb_yf_composer
composer_boundary_FILES := $(COMPOSER_FILES)
composer_boundary_VERILATOR := $(COMPOSER_VERILATOR)
composer_boundary_ARGS  := +test=boundary +seed=8

TESTS                 += composer_small
composer_small_TOP   := tb_yf_composer
composer_small_FILES := $(COMPOSER_FILES)
composer_small_VERILATOR := $(COMPOSER_VERILATOR)
composer_small_ARGS  := -GNUM_LANES=2 +test=formula +seed=7

TESTS                         += composer_kalman_formula
composer_kalman_formula_TOP   := tb_yf_composer
composer_kalman_formula_FILES := $(COMPOSER_FILES)
composer_kalman_formula_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_formula_ARGS  := +test=kalman_formula +seed=9

TESTS                       += composer_kalman_start
composer_kalman_start_TOP   := tb_yf_composer
composer_kalman_start_FILES := $(COMPOSER_FILES)
composer_kalman_start_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_start_ARGS  := +test=kalman_start +seed=10

TESTS                        += composer_kalman_switch
composer_kalman_switch_TOP   := tb_yf_composer
composer_kalman_switch_FILES := $(COMPOSER_FILES)
composer_kalman_switch_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_switch_ARGS  := +test=kalman_switch +seed=11

TESTS                       += composer_kalman_entry
composer_kalman_entry_TOP   := tb_yf_composer
composer_kalman_entry_FILES := $(COMPOSER_FILES)
composer_kalman_entry_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_entry_ARGS  := +test=kalman_entry +seed=16

TESTS                       += composer_kalman_limit
composer_kalman_limit_TOP   := tb_yf_composer
composer_kalman_limit_FILES := $(COMPOSER_FILES)
composer_kalman_limit_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_limit_ARGS  := +test=kalman_limit +seed=14

TESTS                      += composer_kalman_code
composer_kalman_code_TOP   := tb_yf_composer
composer_kalman_code_FILES := $(COMPOSER_FILES)
composer_kalman_code_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_code_ARGS  := +test=kalman_code +seed=12

TESTS                          += composer_kalman_isolated
composer_kalman_isolated_TOP   := tb_yf_composer
composer_kalman_isolated_FILES := $(COMPOSER_FILES)
composer_kalman_isolated_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_isolated_ARGS  := +test=kalman_isolated +seed=13

COMPOSER_AID_TESTS := exact ahead two reject recompose first clear random wrap stream load late \
  running early waiting latency

define composer_aid_test
TESTS += composer_aid_$(1)
composer_aid_$(1)_TOP := tb_yf_composer
composer_aid_$(1)_FILES := $$(COMPOSER_FILES)
composer_aid_$(1)_VERILATOR := $$(COMPOSER_VERILATOR)
composer_aid_$(1)_ARGS := +test=aid_$(1) +seed=$(2)
endef

$(eval $(call composer_aid_test,exact,21))
$(eval $(call composer_aid_test,ahead,22))
$(eval $(call composer_aid_test,two,23))
$(eval $(call composer_aid_test,reject,24))
$(eval $(call composer_aid_test,recompose,25))
$(eval $(call composer_aid_test,first,26))
$(eval $(call composer_aid_test,clear,27))
$(eval $(call composer_aid_test,random,28))
$(eval $(call composer_aid_test,wrap,29))
$(eval $(call composer_aid_test,stream,30))
$(eval $(call composer_aid_test,load,31))
$(eval $(call composer_aid_test,late,32))
$(eval $(call composer_aid_test,running,33))
$(eval $(call composer_aid_test,early,34))
$(eval $(call composer_aid_test,waiting,35))
$(eval $(call composer_aid_test,latency,36))

TESTS                            += composer_kalman_code_rate
composer_kalman_code_rate_TOP   := tb_yf_composer
composer_kalman_code_rate_FILES := $(COMPOSER_FILES)
composer_kalman_code_rate_VERILATOR := $(COMPOSER_VERILATOR)
composer_kalman_code_rate_ARGS  := +test=kalman_code_rate +seed=15

TESTS                          += composer_prm_next_cycle
composer_prm_next_cycle_TOP   := tb_yf_composer
composer_prm_next_cycle_FILES := $(COMPOSER_FILES)
composer_prm_next_cycle_VERILATOR := $(COMPOSER_VERILATOR)
composer_prm_next_cycle_ARGS  := +test=prm_next_cycle +seed=32
