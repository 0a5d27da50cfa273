// Compressed LU sizes from zstd and lz4 on generated 4 KiB data
#include "comp_sizes.h"

#include <lz4.h>
#include <zstd.h>

#include <cstdio>
#include <stdexcept>

namespace thb::ref {

namespace {

constexpr size_t kLuBytes = 4096;
constexpr int kZstdLevel = 3;

// splitmix64, so the data depends only on the seed, the LPN and the version
class Stream {
 public:
  explicit Stream(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  unsigned below(unsigned bound) { return static_cast<unsigned>(next() % bound); }
  double uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t state_;
};

const char* const kWords[] = {
    "block",  "flash", "write", "erase",   "page",   "logical", "unit",   "archive",
    "cold",   "index", "entry", "journal", "record", "status",  "offset", "length",
    "commit", "table", "value", "key",     "the",    "of",      "and",    "to",
    "data",   "time",  "node",  "field",   "hash",   "shard",   "batch",  "segment",
};
constexpr unsigned kWordCount = sizeof(kWords) / sizeof(kWords[0]);

void fill_text(Stream& rng, std::vector<uint8_t>& out, size_t from, size_t to) {
  size_t at = from;
  while (at < to) {
    const char* word = kWords[rng.below(kWordCount)];
    for (const char* c = word; *c != 0 && at < to; ++c) out[at++] = static_cast<uint8_t>(*c);
    if (at < to) out[at++] = rng.below(12) == 0 ? '\n' : ' ';
  }
}

void fill_random(Stream& rng, std::vector<uint8_t>& out, size_t from, size_t to) {
  for (size_t at = from; at < to; ++at) out[at] = static_cast<uint8_t>(rng.next() >> 24);
}

}  // namespace

const char* codec_name(Codec codec) { return codec == Codec::kZstd ? "zstd-3" : "lz4"; }

const char* content_name(Content content) {
  switch (content) {
    case Content::kSparse:
      return "sparse";
    case Content::kRecords:
      return "records";
    case Content::kText:
      return "text";
    case Content::kMixed:
      return "mixed";
    case Content::kRandom:
      return "random";
  }
  return "?";
}

unsigned compressed_size(const std::vector<uint8_t>& data, Codec codec) {
  std::vector<char> out;
  size_t size = 0;
  if (codec == Codec::kZstd) {
    out.resize(ZSTD_compressBound(data.size()));
    size = ZSTD_compress(out.data(), out.size(), data.data(), data.size(), kZstdLevel);
    if (ZSTD_isError(size)) throw std::runtime_error(ZSTD_getErrorName(size));
  } else {
    out.resize(static_cast<size_t>(LZ4_compressBound(static_cast<int>(data.size()))));
    const int result = LZ4_compress_default(reinterpret_cast<const char*>(data.data()), out.data(),
                                            static_cast<int>(data.size()),
                                            static_cast<int>(out.size()));
    if (result <= 0) throw std::runtime_error("lz4 compression failed");
    size = static_cast<size_t>(result);
  }
  if (size == 0) throw std::runtime_error("compressed to 0 bytes");
  return size >= kLuBytes ? static_cast<unsigned>(kLuBytes) : static_cast<unsigned>(size);
}

CompSizes::CompSizes(uint64_t seed) : seed_(seed * 0xd1b54a32d192ed03ull + 0x2545f4914f6cdd1dull) {}

std::vector<uint8_t> CompSizes::data(uint64_t lpn, unsigned version, Content* kind) const {
  Stream rng(seed_ ^ (lpn * 0x9e3779b97f4a7c15ull) ^ (uint64_t{version} << 48));
  double roll = rng.uniform();
  unsigned pick = 0;
  while (pick + 1 < kContentKinds && roll >= mix_[pick]) roll -= mix_[pick++];
  const Content content = static_cast<Content>(pick);
  if (kind != nullptr) *kind = content;

  std::vector<uint8_t> out(kLuBytes, 0);
  switch (content) {
    case Content::kSparse: {
      const unsigned records = 1 + rng.below(6);
      for (unsigned i = 0; i < records; ++i) {
        const size_t at = rng.below(kLuBytes - 64);
        fill_text(rng, out, at, at + 16 + rng.below(48));
      }
      break;
    }
    case Content::kRecords: {
      // 64-byte records: a fixed tag, a counter and a few small random fields
      const uint64_t base = rng.next();
      for (size_t at = 0; at < kLuBytes; at += 64) {
        const uint64_t index = at / 64;
        for (unsigned b = 0; b < 8; ++b) out[at + b] = static_cast<uint8_t>(base >> (8 * b));
        for (unsigned b = 0; b < 8; ++b) {
          out[at + 8 + b] = static_cast<uint8_t>((base + index) >> (8 * b));
        }
        for (unsigned b = 16; b < 28; ++b) out[at + b] = static_cast<uint8_t>(rng.below(16));
        fill_text(rng, out, at + 32, at + 48);
      }
      break;
    }
    case Content::kText:
      fill_text(rng, out, 0, kLuBytes);
      break;
    case Content::kMixed: {
      fill_text(rng, out, 0, kLuBytes);
      const unsigned stretches = 2 + rng.below(6);
      for (unsigned i = 0; i < stretches; ++i) {
        const size_t at = rng.below(kLuBytes - 512);
        fill_random(rng, out, at, at + 128 + rng.below(384));
      }
      break;
    }
    case Content::kRandom:
      fill_random(rng, out, 0, kLuBytes);
      break;
  }
  return out;
}

unsigned CompSizes::size(uint64_t lpn, unsigned version, Codec codec) {
  Content kind = Content::kRandom;
  const unsigned bytes = compressed_size(data(lpn, version, &kind), codec);
  ++stats_.sizes;
  stats_.bytes += bytes;
  stats_.stored_whole += bytes == kLuBytes;
  ++stats_.kinds[static_cast<unsigned>(kind)];
  stats_.kind_bytes[static_cast<unsigned>(kind)] += bytes;
  return bytes;
}

std::string CompSizes::summary() const {
  char text[512];
  int used = std::snprintf(text, sizeof(text), "%llu sizes, mean %.0f bytes, %llu stored whole;",
                           static_cast<unsigned long long>(stats_.sizes),
                           stats_.sizes ? static_cast<double>(stats_.bytes) / stats_.sizes : 0.0,
                           static_cast<unsigned long long>(stats_.stored_whole));
  for (unsigned k = 0; k < kContentKinds; ++k) {
    if (used <= 0 || used >= static_cast<int>(sizeof(text))) break;
    const uint64_t count = stats_.kinds[k];
    used += std::snprintf(text + used, sizeof(text) - static_cast<size_t>(used),
                          " %s %llu (mean %.0f)",
                          content_name(static_cast<Content>(k)),
                          static_cast<unsigned long long>(count),
                          count ? static_cast<double>(stats_.kind_bytes[k]) / count : 0.0);
  }
  return text;
}

}  // namespace thb::ref
