TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_REUSE   := top_default
TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_TOP     := mft_top
TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_MODE    := cpp
TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_ARGS    := +test=loss_journal_late_read +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_LOSS_JOURNAL_LATE_READ_TIMEOUT := 1200
