// The reference shifts each byte in most significant bit first through the unreflected
// Castagnoli polynomial, on bit-reversed bytes, and reverses the remainder at the end. That is
// the same CRC as the reflected form of the RTL, reached by a different route.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vcommon_crc32c_tb.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "verilated.h"

namespace {

constexpr uint32_t kPoly = 0x1EDC6F41u;

uint8_t reverse8(uint8_t value) {
    uint8_t out = 0;
    for (int bit = 0; bit < 8; bit++) {
        if (value & (1u << bit)) out |= static_cast<uint8_t>(0x80u >> bit);
    }
    return out;
}

uint32_t reverse32(uint32_t value) {
    uint32_t out = 0;
    for (int bit = 0; bit < 32; bit++) {
        if (value & (1u << bit)) out |= 0x80000000u >> bit;
    }
    return out;
}

uint32_t reference_crc(const std::vector<uint8_t>& bytes) {
    uint32_t crc = 0xFFFFFFFFu;
    for (uint8_t byte : bytes) {
        crc ^= static_cast<uint32_t>(reverse8(byte)) << 24;
        for (int bit = 0; bit < 8; bit++) {
            crc = (crc & 0x80000000u) ? (crc << 1) ^ kPoly : crc << 1;
        }
    }
    return reverse32(crc) ^ 0xFFFFFFFFu;
}

// xorshift64
uint64_t rng_state = 1;
uint32_t rand32() {
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return static_cast<uint32_t>(rng_state >> 32);
}

// byte 0 sits in the least significant bits of the port
template <typename Port>
void load_wide(Port& port, const std::vector<uint8_t>& bytes) {
    const size_t words = (bytes.size() + 3) / 4;
    for (size_t word = 0; word < words; word++) port[word] = 0;
    for (size_t i = 0; i < bytes.size(); i++) port[i / 4] |= static_cast<uint32_t>(bytes[i]) << (8 * (i % 4));
}

int failures = 0;
int checks = 0;

void expect(const char* what, uint32_t got, uint32_t want) {
    checks++;
    if (got != want) {
        if (failures < 10) std::printf("%s: crc %08x expected %08x\n", what, got, want);
        failures++;
    }
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto top = std::make_unique<Vcommon_crc32c_tb>(context.get());

    uint64_t seed = 1;
    const char* arg = context->commandArgsPlusMatch("seed=");
    if (arg && std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
    rng_state = seed * 0x9E3779B97F4A7C15ull + 1;

    // published check values
    const std::string check = "123456789";
    const std::vector<uint8_t> check_bytes(check.begin(), check.end());
    expect("model check value", reference_crc(check_bytes), 0xE3069283u);
    expect("model 32 zero bytes", reference_crc(std::vector<uint8_t>(32, 0x00)), 0x8A9136AAu);
    expect("model 32 one bytes", reference_crc(std::vector<uint8_t>(32, 0xFF)), 0x62A8AB43u);

    load_wide(top->i_data_9, check_bytes);
    load_wide(top->i_data_32, std::vector<uint8_t>(32, 0x00));
    top->eval();
    expect("check value", top->o_crc_9, 0xE3069283u);
    expect("32 zero bytes", top->o_crc_32, 0x8A9136AAu);
    load_wide(top->i_data_32, std::vector<uint8_t>(32, 0xFF));
    top->eval();
    expect("32 one bytes", top->o_crc_32, 0x62A8AB43u);

    // one hot and random inputs
    for (int round = 0; round < 20000; round++) {
        std::vector<uint8_t> bytes_1(1), bytes_9(9), bytes_12(12), bytes_32(32);
        if (round < 96) {
            bytes_12[round / 8] = static_cast<uint8_t>(1u << (round % 8));
        } else {
            for (auto& byte : bytes_12) byte = static_cast<uint8_t>(rand32());
        }
        for (auto& byte : bytes_9) byte = static_cast<uint8_t>(rand32());
        for (auto& byte : bytes_32) byte = static_cast<uint8_t>(rand32());
        bytes_1[0] = static_cast<uint8_t>(round);

        top->i_data_1 = bytes_1[0];
        load_wide(top->i_data_9, bytes_9);
        load_wide(top->i_data_12, bytes_12);
        load_wide(top->i_data_32, bytes_32);
        top->eval();
        expect("1 byte", top->o_crc_1, reference_crc(bytes_1));
        expect("9 bytes", top->o_crc_9, reference_crc(bytes_9));
        expect("12 bytes", top->o_crc_12, reference_crc(bytes_12));
        expect("32 bytes", top->o_crc_32, reference_crc(bytes_32));
    }

    top->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf("common_crc32c: %d passed, %d failed\n", checks - failures, failures);
    return failures == 0 ? 0 : 1;
}
