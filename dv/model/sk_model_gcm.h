// AES-GCM seal for the reference model

#ifndef SK_MODEL_GCM_H
#define SK_MODEL_GCM_H

#include <cstddef>
#include <cstdint>

namespace skm {

// Encrypt text in place and write the 16-byte tag. Returns false when
// OpenSSL refuses the call.
bool gcm_seal(const uint8_t* key, size_t key_len, const uint8_t nonce[12],
              const uint8_t* aad, size_t aad_len, uint8_t* text,
              size_t text_len, uint8_t tag[16]);

}  // namespace skm

#endif
