// AES-GCM seal for the reference model

#include "sk_model_gcm.h"

#include <openssl/evp.h>

namespace skm {

bool gcm_seal(const uint8_t* key, size_t key_len, const uint8_t nonce[12],
              const uint8_t* aad, size_t aad_len, uint8_t* text,
              size_t text_len, uint8_t tag[16]) {
  const EVP_CIPHER* cipher =
      key_len == 32 ? EVP_aes_256_gcm() : EVP_aes_128_gcm();
  EVP_CIPHER_CTX* ctx = EVP_CIPHER_CTX_new();
  if (ctx == nullptr) return false;

  int out_len = 0;
  bool ok = EVP_EncryptInit_ex(ctx, cipher, nullptr, nullptr, nullptr) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, nullptr) == 1;
  ok = ok && EVP_EncryptInit_ex(ctx, nullptr, nullptr, key, nonce) == 1;

  // Feed AAD, then text
  if (ok && aad_len > 0) {
    ok = EVP_EncryptUpdate(ctx, nullptr, &out_len, aad,
                           static_cast<int>(aad_len)) == 1;
  }
  if (ok && text_len > 0) {
    ok = EVP_EncryptUpdate(ctx, text, &out_len, text,
                           static_cast<int>(text_len)) == 1;
  }

  // Close and read the tag
  ok = ok && EVP_EncryptFinal_ex(ctx, text + text_len, &out_len) == 1;
  ok = ok && EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag) == 1;

  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

}  // namespace skm
