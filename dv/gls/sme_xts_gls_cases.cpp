// Cases for the sme_xts gate-level harness, from OpenSSL through the reference model
#include <openssl/evp.h>

#include <cstdio>
#include <cstdlib>
#include <random>

#include "sme_ref.h"

using sme_ref::Key;
using sme_ref::Line;

namespace {

constexpr unsigned kRows = 128;
constexpr unsigned kLineIndexBits = 34;
constexpr unsigned kBlockBytes = 16;

void ecb(const Key& key, const uint8_t* in, uint8_t* out) {
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int length = 0;
  if (context == nullptr || EVP_EncryptInit_ex(context, EVP_aes_256_ecb(), nullptr, key.data(), nullptr) != 1 ||
      EVP_CIPHER_CTX_set_padding(context, 0) != 1 || EVP_EncryptUpdate(context, out, &length, in, 16) != 1) {
    std::fprintf(stderr, "OpenSSL AES-ECB failed\n");
    std::exit(1);
  }
  EVP_CIPHER_CTX_free(context);
}

void put_hex(FILE* file, const uint8_t* bytes, unsigned count) {
  for (unsigned k = count; k-- > 0;) std::fprintf(file, "%02x", bytes[k]);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: %s <seed> <out.hex>\n", argv[0]);
    return 2;
  }
  std::mt19937_64 random(std::strtoull(argv[1], nullptr, 0));
  FILE* file = std::fopen(argv[2], "w");
  if (file == nullptr) {
    std::perror(argv[2]);
    return 1;
  }

  // Data and tweak keys of every key ID
  Key data_keys[sme_ref::kMaxKeys];
  Key tweak_keys[sme_ref::kMaxKeys];
  for (unsigned keyid = 0; keyid < sme_ref::kMaxKeys; keyid++) {
    for (auto& byte : data_keys[keyid]) byte = static_cast<uint8_t>(random());
    for (auto& byte : tweak_keys[keyid]) byte = static_cast<uint8_t>(random());
  }

  // One row per tracker entry: key ID, line index, the four tweaks, plaintext and ciphertext.
  // The first rows take the lowest and highest line and key ID.
  for (unsigned row = 0; row < kRows; row++) {
    unsigned keyid = static_cast<unsigned>(random() % sme_ref::kMaxKeys);
    uint64_t line_index = random() & ((uint64_t{1} << kLineIndexBits) - 1);
    if (row < 4) {
      keyid = (row & 1) ? sme_ref::kMaxKeys - 1 : 0;
      line_index = (row & 2) ? (uint64_t{1} << kLineIndexBits) - 1 : 0;
    }
    uint64_t line_addr = line_index << 6;
    Line plain;
    for (auto& byte : plain) byte = static_cast<uint8_t>(random());
    Line cipher = sme_ref::xts_encrypt(data_keys[keyid], tweak_keys[keyid], line_addr, plain);
    if (sme_ref::xts_decrypt(data_keys[keyid], tweak_keys[keyid], line_addr, cipher) != plain) {
      std::fprintf(stderr, "row %u: XTS decryption does not return the plaintext\n", row);
      return 1;
    }

    // Tweaks of the four blocks: T from AES-ECB of the address, then times alpha
    Line tweaks{};
    uint8_t address[kBlockBytes] = {};
    for (int k = 0; k < 8; k++) address[k] = static_cast<uint8_t>(line_addr >> (8 * k));
    ecb(tweak_keys[keyid], address, tweaks.data());
    for (unsigned block = 1; block < 4; block++) {
      const uint8_t* last = &tweaks[(block - 1) * kBlockBytes];
      uint8_t* next = &tweaks[block * kBlockBytes];
      for (unsigned k = 0; k < kBlockBytes; k++) {
        next[k] = static_cast<uint8_t>(last[k] << 1 | (k > 0 ? last[k - 1] >> 7 : 0));
      }
      if (last[kBlockBytes - 1] & 0x80) next[0] ^= 0x87;
    }

    // The tweaks must rebuild OpenSSL's XTS ciphertext block by block
    for (unsigned block = 0; block < 4; block++) {
      uint8_t whitened[kBlockBytes];
      uint8_t encrypted[kBlockBytes];
      for (unsigned k = 0; k < kBlockBytes; k++) {
        whitened[k] = plain[block * kBlockBytes + k] ^ tweaks[block * kBlockBytes + k];
      }
      ecb(data_keys[keyid], whitened, encrypted);
      for (unsigned k = 0; k < kBlockBytes; k++) {
        if ((encrypted[k] ^ tweaks[block * kBlockBytes + k]) != cipher[block * kBlockBytes + k]) {
          std::fprintf(stderr, "row %u: tweaks do not match OpenSSL XTS in block %u\n", row, block);
          return 1;
        }
      }
    }

    // Most significant first, as $readmemh reads it
    std::fprintf(file, "%02x%010llx", keyid, static_cast<unsigned long long>(line_index));
    put_hex(file, tweaks.data(), sme_ref::kLineBytes);
    put_hex(file, plain.data(), sme_ref::kLineBytes);
    put_hex(file, cipher.data(), sme_ref::kLineBytes);
    std::fprintf(file, "\n");
  }
  std::fclose(file);
  return 0;
}
