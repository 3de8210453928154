#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "jm_sfu_model.h"

// reads raw little-endian FP32 arguments on stdin, writes the model results on stdout
int main(int argc, char** argv) {
    if (argc != 2) {
        std::fprintf(stderr, "usage: %s <function code>\n", argv[0]);
        return 2;
    }
    const auto fn = static_cast<jm::SfuFn>(std::strtoul(argv[1], nullptr, 0));
    std::vector<uint32_t> buffer(1 << 16);
    size_t count = 0;
    while ((count = std::fread(buffer.data(), sizeof(uint32_t), buffer.size(), stdin)) > 0) {
        for (size_t i = 0; i < count; ++i) {
            buffer[i] = jm::sfu_eval(fn, buffer[i]);
        }
        if (std::fwrite(buffer.data(), sizeof(uint32_t), count, stdout) != count) {
            return 1;
        }
    }
    return std::ferror(stdin) ? 1 : 0;
}
