BIAS ?= 8
SEEDS ?= 5
FIRST_SEED ?= 1
HOTSPOT_JOBS ?= 2
HOTSPOT_DIR ?= $(BUILD_DIR)/hotspot

.PHONY: hotspot

# hotspot: the hot-spot test of bias BIAS on seeds FIRST_SEED to SEEDS of one large build, with
# the ideal-buffer replay of each offered trace, outside CI. It fails unless every seed keeps
# the loss with the pool at most half the loss without it, in frames and in bytes.
# HOTSPOT_ARGS passes plusargs to every run (+cycles=N), HOTSPOT_NO_BUILD=1 reuses the last build.
hotspot:
	python3 dv/tests/hotspot/seeds.py --bias $(BIAS) --seeds $(SEEDS) --first $(FIRST_SEED) \
	  --jobs $(HOTSPOT_JOBS) --build-dir $(BUILD_DIR)/test --out $(HOTSPOT_DIR) \
	  $(if $(HOTSPOT_NO_BUILD),--no-build) $(if $(HOTSPOT_ARGS),-- $(HOTSPOT_ARGS))
