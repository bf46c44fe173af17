rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/composer/yf_composer_pkg.sv
rtl/composer/yf_composer_record.sv
rtl/composer/yf_composer.sv
