// Line ciphers of the reference model, on OpenSSL libcrypto
#include <openssl/evp.h>

#include <cstdio>
#include <cstring>
#include <stdexcept>

#include "sme_ref.h"

namespace sme_ref {

namespace {

using u128 = unsigned __int128;

struct CipherContext {
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  ~CipherContext() { EVP_CIPHER_CTX_free(context); }
};

void require(int ok, const char* what) {
  if (ok != 1) throw std::runtime_error(std::string("OpenSSL call failed: ") + what);
}

Iv iv_from(u128 value) {
  Iv iv{};
  for (int k = 0; k < 12; k++) iv[11 - k] = static_cast<uint8_t>(value >> (8 * k));
  return iv;
}

uint64_t tag_value(const uint8_t* tag) {
  uint64_t value = 0;
  for (int k = 0; k < 7; k++) value |= uint64_t{tag[k]} << (8 * k);
  return value;
}

// OpenSSL refuses XTS encryption when both key halves are equal, which the engine allows (a
// zeroized key, or a test that loads one key twice). We build XTS from AES-ECB for that case.
void xts_by_blocks(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& in, Line& out,
                   bool encrypt) {
  uint8_t tweak[16] = {};
  uint8_t address[16] = {};
  for (int k = 0; k < 8; k++) address[k] = static_cast<uint8_t>(line_addr >> (8 * k));
  int length = 0;
  {
    CipherContext cipher;
    require(EVP_EncryptInit_ex(cipher.context, EVP_aes_256_ecb(), nullptr, tweak_key.data(), nullptr), "tweak init");
    EVP_CIPHER_CTX_set_padding(cipher.context, 0);
    require(EVP_EncryptUpdate(cipher.context, tweak, &length, address, 16), "tweak");
  }

  CipherContext cipher;
  require(EVP_CipherInit_ex(cipher.context, EVP_aes_256_ecb(), nullptr, data_key.data(), nullptr, encrypt ? 1 : 0),
          "data init");
  EVP_CIPHER_CTX_set_padding(cipher.context, 0);
  for (int block = 0; block < 4; block++) {
    uint8_t buffer[16];
    for (int k = 0; k < 16; k++) buffer[k] = in[16 * block + k] ^ tweak[k];
    require(EVP_CipherUpdate(cipher.context, buffer, &length, buffer, 16), "data");
    for (int k = 0; k < 16; k++) out[16 * block + k] = buffer[k] ^ tweak[k];

    // tweak times alpha, little-endian
    uint8_t carry = 0;
    for (int k = 0; k < 16; k++) {
      uint8_t next = tweak[k] >> 7;
      tweak[k] = static_cast<uint8_t>((tweak[k] << 1) | carry);
      carry = next;
    }
    if (carry) tweak[0] ^= 0x87;
  }
}

Line xts(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& in, bool encrypt) {
  Line out{};
  if (data_key == tweak_key) {
    xts_by_blocks(data_key, tweak_key, line_addr, in, out, encrypt);
    return out;
  }

  uint8_t key[64];
  std::memcpy(key, data_key.data(), 32);
  std::memcpy(key + 32, tweak_key.data(), 32);
  uint8_t tweak[16] = {};
  for (int k = 0; k < 8; k++) tweak[k] = static_cast<uint8_t>(line_addr >> (8 * k));

  CipherContext cipher;
  int length = 0;
  require(EVP_CipherInit_ex(cipher.context, EVP_aes_256_xts(), nullptr, key, tweak, encrypt ? 1 : 0), "xts init");
  require(EVP_CipherUpdate(cipher.context, out.data(), &length, in.data(), kLineBytes), "xts");
  require(EVP_CipherFinal_ex(cipher.context, out.data() + length, &length), "xts final");
  return out;
}

}  // namespace

Line xts_encrypt(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& plain) {
  return xts(data_key, tweak_key, line_addr & kAddrMask & ~uint64_t{63}, plain, true);
}

Line xts_decrypt(const Key& data_key, const Key& tweak_key, uint64_t line_addr, const Line& cipher) {
  return xts(data_key, tweak_key, line_addr & kAddrMask & ~uint64_t{63}, cipher, false);
}

Iv gcm_data_iv(uint32_t line_index, uint64_t major, unsigned minor) {
  u128 value = (u128(line_index & 0x0FFFFFFFu) << 68) | (u128(major & ((uint64_t{1} << 58) - 1)) << 10) |
               (u128(minor & 63u) << 4);
  return iv_from(value);
}

Aad gcm_data_aad(uint64_t line_addr, unsigned keyid) {
  Aad aad{};
  for (int k = 0; k < 8; k++) aad[7 - k] = static_cast<uint8_t>(line_addr >> (8 * k));
  aad[8] = static_cast<uint8_t>(keyid);
  return aad;
}

uint64_t gcm_encrypt(const Key& key, const Iv& iv, const uint8_t* aad, size_t aad_bytes, const Line* plain,
                     Line* cipher) {
  CipherContext context;
  int length = 0;
  require(EVP_EncryptInit_ex(context.context, EVP_aes_256_gcm(), nullptr, nullptr, nullptr), "gcm init");
  require(EVP_CIPHER_CTX_ctrl(context.context, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr), "gcm ivlen");
  require(EVP_EncryptInit_ex(context.context, nullptr, nullptr, key.data(), iv.data()), "gcm key");
  if (aad_bytes) require(EVP_EncryptUpdate(context.context, nullptr, &length, aad, static_cast<int>(aad_bytes)), "aad");
  if (plain) require(EVP_EncryptUpdate(context.context, cipher->data(), &length, plain->data(), kLineBytes), "gcm");
  uint8_t scratch[16];
  require(EVP_EncryptFinal_ex(context.context, scratch, &length), "gcm final");
  uint8_t tag[16];
  require(EVP_CIPHER_CTX_ctrl(context.context, EVP_CTRL_GCM_GET_TAG, 16, tag), "gcm tag");
  return tag_value(tag);
}

bool gcm_decrypt(const Key& key, const Iv& iv, const uint8_t* aad, size_t aad_bytes, const Line* cipher,
                 uint64_t tag, Line* plain) {
  CipherContext context;
  int length = 0;
  require(EVP_DecryptInit_ex(context.context, EVP_aes_256_gcm(), nullptr, nullptr, nullptr), "gcm init");
  require(EVP_CIPHER_CTX_ctrl(context.context, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr), "gcm ivlen");
  require(EVP_DecryptInit_ex(context.context, nullptr, nullptr, key.data(), iv.data()), "gcm key");
  if (aad_bytes) require(EVP_DecryptUpdate(context.context, nullptr, &length, aad, static_cast<int>(aad_bytes)), "aad");
  if (cipher) require(EVP_DecryptUpdate(context.context, plain->data(), &length, cipher->data(), kLineBytes), "gcm");
  uint8_t tag_bytes[7];
  for (int k = 0; k < 7; k++) tag_bytes[k] = static_cast<uint8_t>(tag >> (8 * k));
  require(EVP_CIPHER_CTX_ctrl(context.context, EVP_CTRL_GCM_SET_TAG, 7, tag_bytes), "gcm set tag");
  uint8_t scratch[16];
  return EVP_DecryptFinal_ex(context.context, scratch, &length) == 1;
}

Iv meta_iv(uint64_t meta_line_addr, uint64_t version) {
  u128 value = (u128((meta_line_addr & kAddrMask) >> 6) << 62) | (u128(version & ((uint64_t{1} << 56) - 1)) << 6);
  return iv_from(value);
}

uint64_t meta_tag(const Key& internal_key, uint64_t meta_line_addr, uint64_t version, const Line& content) {
  Line aad = content;
  set_bits(aad, 456, 56, 0);
  return gcm_encrypt(internal_key, meta_iv(meta_line_addr, version), aad.data(), kLineBytes, nullptr, nullptr);
}

bool meta_tag_ok(const Key& internal_key, uint64_t meta_line_addr, uint64_t version, const Line& stored) {
  return meta_tag(internal_key, meta_line_addr, version, stored) == get_bits(stored, 456, 56);
}

Line built_meta_line(const Key& internal_key, uint64_t meta_line_addr) {
  Line line{};
  set_bits(line, 456, 56, meta_tag(internal_key, meta_line_addr, 0, line));
  return line;
}

LogClass gcm_open(const RegionMap& region, uint64_t addr, unsigned keyid, const Key& key,
                  const GcmState::Counter& counter, const MacSlot& slot, const Line& cipher, Line& plain) {
  plain = Line{};
  if (counter.zero()) return LogClass::None;
  if (slot.reserved || slot.keyid != keyid) return LogClass::DataTag;

  uint64_t line_addr = addr & ~uint64_t{63};
  Iv iv = gcm_data_iv(region.line_index(line_addr), counter.major, counter.minor);
  Aad aad = gcm_data_aad(line_addr, keyid);
  Line opened{};
  if (!gcm_decrypt(key, iv, aad.data(), aad.size(), &cipher, slot.tag, &opened)) return LogClass::DataTag;
  plain = opened;
  return LogClass::None;
}

}  // namespace sme_ref
