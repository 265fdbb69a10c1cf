TOP_DEFAULT_SKEW_REUSE   := top_default
TOP_DEFAULT_SKEW_TOP     := mft_top
TOP_DEFAULT_SKEW_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_SKEW_MODE    := cpp
TOP_DEFAULT_SKEW_ARGS    := +test=wa_skew +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1 +compare=build/test/top_nohotcold_skew/run.log
TOP_DEFAULT_SKEW_TIMEOUT := 1500

# The figure of the build without the split comes from its own run of the same trace, which must
# pass first. The old result is removed so that a skipped run is never read as a pass.
top_default_skew_goal := $(.DEFAULT_GOAL)
test-top_default_skew: top_default_skew-clear test-top_nohotcold_skew
top_default_skew-clear: FORCE
	@rm -f $(BUILD)/test/top_default_skew/result
.DEFAULT_GOAL := $(top_default_skew_goal)
