COMMON_CRC32C_TOP   := common_crc32c_tb
COMMON_CRC32C_FILES := -f rtl/common.f dv/unit/common_crc32c/common_crc32c_tb.sv dv/unit/common_crc32c/common_crc32c_main.cpp
COMMON_CRC32C_ARGS  := +seed=1
COMMON_CRC32C_MODE  := cpp
