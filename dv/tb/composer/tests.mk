COMPOSER_FILES := rtl/composer/composer.f rtl/sim_macros.f dv/tb/composer/tb_yf_composer.sv

TESTS                   += composer_formula
composer_formula_TOP   := tb_yf_composer
composer_formula_FILES := $(COMPOSER_FILES)
composer_formula_ARGS  := +test=formula +seed=1

TESTS                 += composer_start
composer_start_TOP   := tb_yf_composer
composer_start_FILES := $(COMPOSER_FILES)
composer_start_ARGS  := +test=start +seed=2

TESTS                  += composer_commit
composer_commit_TOP   := tb_yf_composer
composer_commit_FILES := $(COMPOSER_FILES)
composer_commit_ARGS  := +test=commit +seed=3

TESTS                   += composer_residue
composer_residue_TOP   := tb_yf_composer
composer_residue_FILES := $(COMPOSER_FILES)
composer_residue_ARGS  := +test=residue +seed=4

TESTS                  += composer_record
composer_record_TOP   := tb_yf_composer
composer_record_FILES := $(COMPOSER_FILES)
composer_record_ARGS  := +test=record +seed=5

TESTS                += composer_rate
composer_rate_TOP   := tb_yf_composer
composer_rate_FILES := $(COMPOSER_FILES)
composer_rate_ARGS  := +test=rate +seed=6

TESTS                    += composer_boundary
composer_boundary_TOP   := tb_yf_composer
composer_boundary_FILES := $(COMPOSER_FILES)
composer_boundary_ARGS  := +test=boundary +seed=8

TESTS                 += composer_small
composer_small_TOP   := tb_yf_composer
composer_small_FILES := $(COMPOSER_FILES)
composer_small_ARGS  := -GNUM_LANES=2 +test=formula +seed=7

TESTS                         += composer_kalman_formula
composer_kalman_formula_TOP   := tb_yf_composer
composer_kalman_formula_FILES := $(COMPOSER_FILES)
composer_kalman_formula_ARGS  := +test=kalman_formula +seed=9

TESTS                       += composer_kalman_start
composer_kalman_start_TOP   := tb_yf_composer
composer_kalman_start_FILES := $(COMPOSER_FILES)
composer_kalman_start_ARGS  := +test=kalman_start +seed=10

TESTS                        += composer_kalman_switch
composer_kalman_switch_TOP   := tb_yf_composer
composer_kalman_switch_FILES := $(COMPOSER_FILES)
composer_kalman_switch_ARGS  := +test=kalman_switch +seed=11

TESTS                      += composer_kalman_code
composer_kalman_code_TOP   := tb_yf_composer
composer_kalman_code_FILES := $(COMPOSER_FILES)
composer_kalman_code_ARGS  := +test=kalman_code +seed=12

TESTS                          += composer_kalman_isolated
composer_kalman_isolated_TOP   := tb_yf_composer
composer_kalman_isolated_FILES := $(COMPOSER_FILES)
composer_kalman_isolated_ARGS  := +test=kalman_isolated +seed=13
