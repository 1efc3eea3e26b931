REGMAP_DIR := $(BUILD_DIR)/regmap

.PHONY: test-regmap

# port and register tables of doc/interface.rst against mv_switch, the headers and mv_pkg
test-regmap:
	python3 dv/regmap/check_regmap.py --build-dir $(REGMAP_DIR) --cc $(CC) --cxx $(CXX)

TEST_TARGETS += test-regmap
