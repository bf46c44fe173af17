rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/composer/yf_composer_pkg.sv
rtl/composer/yf_composer_record.sv
rtl/composer/yf_composer_out.sv
rtl/composer/yf_composer_mul.sv
rtl/composer/yf_composer_aid.sv
rtl/composer/yf_composer_cmd.sv
rtl/composer/yf_composer_words.sv
rtl/composer/yf_composer_regs.sv
rtl/composer/yf_composer.sv
