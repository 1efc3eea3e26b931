REGMAP_DIR := $(BUILD_DIR)/regmap

.PHONY: test-regmap

# register table of doc/interface.rst against sw/mv_regs.h, dv/tb/regs.h and mv_pkg
test-regmap:
	python3 dv/regmap/check_regmap.py --build-dir $(REGMAP_DIR) --cc $(CC) --cxx $(CXX)

TEST_TARGETS += test-regmap
