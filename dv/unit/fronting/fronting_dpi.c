// Ingress GCM reference over OpenSSL

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include <openssl/aes.h>
#include <openssl/evp.h>

#include "svdpi.h"

// The simulator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

#define TEXT_MAX 9216

static uint8_t plain_text[TEXT_MAX];
static uint8_t cipher_text[TEXT_MAX];

// Multiply in GF(2^128) with the GCM bit order
static void gf128_mul(const uint8_t *x, const uint8_t *y, uint8_t *product) {
  uint8_t z[16] = {0};
  uint8_t v[16];

  memcpy(v, y, 16);
  for (int i = 0; i < 128; i++) {
    int carry = v[15] & 1;

    if ((x[i / 8] >> (7 - i % 8)) & 1) {
      for (int j = 0; j < 16; j++) {
        z[j] ^= v[j];
      }
    }
    for (int j = 15; j > 0; j--) {
      v[j] = (uint8_t)((v[j] >> 1) | (v[j - 1] << 7));
    }
    v[0] >>= 1;
    if (carry) {
      v[0] ^= 0xe1;
    }
  }
  memcpy(product, z, 16);
}

// Vector byte access, byte b at bits [8b+7:8b]
static uint8_t get_byte(const svBitVecVal *vector, int bit) {
  return (uint8_t)(vector[bit / 32] >> (bit % 32));
}

static void set_byte(svBitVecVal *vector, int bit, uint8_t value) {
  vector[bit / 32] &= ~((svBitVecVal)0xff << (bit % 32));
  vector[bit / 32] |= (svBitVecVal)value << (bit % 32);
}

// Store a byte string as a block with byte 0 in the top bits
static void set_block(svBitVecVal *vector, int lsb, const uint8_t *block) {
  for (int b = 0; b < 16; b++) {
    set_byte(vector, lsb + 8 * (15 - b), block[b]);
  }
}

static void get_block(const svBitVecVal *vector, uint8_t *block) {
  for (int b = 0; b < 16; b++) {
    block[b] = get_byte(vector, 8 * (15 - b));
  }
}

static void get_key(const svBitVecVal *key, int key256, uint8_t *bytes) {
  memset(bytes, 0, 32);
  for (int b = 0; b < (key256 ? 32 : 16); b++) {
    bytes[b] = get_byte(key, 8 * b);
  }
}

static void put_be32(uint8_t *out, uint32_t value) {
  out[0] = (uint8_t)(value >> 24);
  out[1] = (uint8_t)(value >> 16);
  out[2] = (uint8_t)(value >> 8);
  out[3] = (uint8_t)value;
}

// Form the RFC 4106 nonce and AAD
static int nonce_and_aad(int salt, long long iv, int spi, long long seq, int esn, uint8_t *nonce,
                         uint8_t *aad) {
  put_be32(nonce, (uint32_t)salt);
  put_be32(nonce + 4, (uint32_t)((unsigned long long)iv >> 32));
  put_be32(nonce + 8, (uint32_t)iv);
  put_be32(aad, (uint32_t)spi);
  if (esn) {
    put_be32(aad + 4, (uint32_t)((unsigned long long)seq >> 32));
    put_be32(aad + 8, (uint32_t)seq);
    return 12;
  }
  put_be32(aad + 4, (uint32_t)seq);
  return 8;
}

// Round keys, H and H squared for a key job
void fronting_dpi_keys(const svBitVecVal *key, int key256, svBitVecVal *rk, svBitVecVal *h,
                       svBitVecVal *h2) {
  uint8_t key_bytes[32];
  uint8_t zero[16] = {0};
  uint8_t hash_key[16];
  uint8_t hash_key2[16];
  AES_KEY schedule;
  int rounds = key256 ? 14 : 10;
  int as_bytes;

  get_key(key, key256, key_bytes);
  AES_set_encrypt_key(key_bytes, key256 ? 256 : 128, &schedule);
  AES_encrypt(zero, hash_key, &schedule);
  gf128_mul(hash_key, hash_key, hash_key2);

  // Detect the schedule layout from round key 0, since OpenSSL keeps it as
  // big-endian words or as bytes depending on the build.
  as_bytes = memcmp(schedule.rd_key, key_bytes, 16) == 0;
  for (int word = 0; word < 60; word++) {
    rk[word] = 0;
  }
  for (int round = 0; round <= rounds; round++) {
    uint8_t block[16];

    if (as_bytes) {
      memcpy(block, (const uint8_t *)schedule.rd_key + 16 * round, 16);
    } else {
      for (int word = 0; word < 4; word++) {
        uint32_t value = schedule.rd_key[4 * round + word];
        put_be32(block + 4 * word, value);
      }
    }
    set_block(rk, 128 * round, block);
  }

  set_block(h, 0, hash_key);
  set_block(h2, 0, hash_key2);
}

// Load and read back 32-byte beats of either buffer
void fronting_dpi_put_plain(int index, const svBitVecVal *beat) {
  for (int b = 0; b < 32 && 32 * index + b < TEXT_MAX; b++) {
    plain_text[32 * index + b] = get_byte(beat, 8 * b);
  }
}

void fronting_dpi_get_plain(int index, svBitVecVal *beat) {
  for (int b = 0; b < 32; b++) {
    set_byte(beat, 8 * b, 32 * index + b < TEXT_MAX ? plain_text[32 * index + b] : 0);
  }
}

void fronting_dpi_put_cipher(int index, const svBitVecVal *beat) {
  for (int b = 0; b < 32 && 32 * index + b < TEXT_MAX; b++) {
    cipher_text[32 * index + b] = get_byte(beat, 8 * b);
  }
}

void fronting_dpi_get_cipher(int index, svBitVecVal *beat) {
  for (int b = 0; b < 32; b++) {
    set_byte(beat, 8 * b, 32 * index + b < TEXT_MAX ? cipher_text[32 * index + b] : 0);
  }
}

// Encrypt the plaintext buffer as the sender would and return the ICV
void fronting_dpi_seal(const svBitVecVal *key, int key256, int salt, long long iv, int spi,
                       long long seq, int esn, int text_len, svBitVecVal *icv) {
  uint8_t key_bytes[32];
  uint8_t nonce[12];
  uint8_t aad[12];
  uint8_t tag_bytes[16];
  int aad_len = nonce_and_aad(salt, iv, spi, seq, esn, nonce, aad);
  int length = 0;
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();

  get_key(key, key256, key_bytes);
  memset(cipher_text, 0, sizeof(cipher_text));
  EVP_EncryptInit_ex(ctx, key256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm(), NULL, NULL, NULL);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL);
  EVP_EncryptInit_ex(ctx, NULL, NULL, key_bytes, nonce);
  EVP_EncryptUpdate(ctx, NULL, &length, aad, aad_len);
  EVP_EncryptUpdate(ctx, cipher_text, &length, plain_text, text_len);
  EVP_EncryptFinal_ex(ctx, cipher_text + length, &length);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag_bytes);
  EVP_CIPHER_CTX_free(ctx);

  set_block(icv, 0, tag_bytes);
}

// Decrypt the ciphertext buffer as received and check the received ICV.
// Returns 1 when the ICV authenticates, 0 otherwise.
int fronting_dpi_open(const svBitVecVal *key, int key256, int salt, long long iv, int spi,
                      long long seq, int esn, int text_len, const svBitVecVal *icv) {
  uint8_t key_bytes[32];
  uint8_t nonce[12];
  uint8_t aad[12];
  uint8_t tag_bytes[16];
  uint8_t tail[16];
  int aad_len = nonce_and_aad(salt, iv, spi, seq, esn, nonce, aad);
  int length = 0;
  int ok;
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();

  get_key(key, key256, key_bytes);
  get_block(icv, tag_bytes);
  memset(plain_text, 0, sizeof(plain_text));
  EVP_DecryptInit_ex(ctx, key256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm(), NULL, NULL, NULL);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL);
  EVP_DecryptInit_ex(ctx, NULL, NULL, key_bytes, nonce);
  EVP_DecryptUpdate(ctx, NULL, &length, aad, aad_len);
  EVP_DecryptUpdate(ctx, plain_text, &length, cipher_text, text_len);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_TAG, 16, tag_bytes);
  ok = EVP_DecryptFinal_ex(ctx, tail, &length) > 0;
  EVP_CIPHER_CTX_free(ctx);
  return ok;
}

#ifdef __cplusplus
}
#endif
