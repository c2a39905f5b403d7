// GCM reference model over OpenSSL

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include <openssl/evp.h>

#include "svdpi.h"

// The simulator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

#define TEXT_MAX 16384

static uint8_t plain_text[TEXT_MAX];
static uint8_t cipher_text[TEXT_MAX];
static uint8_t sbox[256];
static int sbox_ready;

static uint8_t rotate_left8(uint8_t value, int shift) {
  return (uint8_t)((value << shift) | (value >> (8 - shift)));
}

// Build the S-box from the field inverse and the affine map
static void init_sbox(void) {
  uint8_t p = 1;
  uint8_t q = 1;

  do {
    p = p ^ (uint8_t)(p << 1) ^ ((p & 0x80) ? 0x1b : 0);
    q ^= (uint8_t)(q << 1);
    q ^= (uint8_t)(q << 2);
    q ^= (uint8_t)(q << 4);
    if (q & 0x80) {
      q ^= 0x09;
    }
    sbox[p] = q ^ rotate_left8(q, 1) ^ rotate_left8(q, 2) ^ rotate_left8(q, 3) ^
              rotate_left8(q, 4) ^ 0x63;
  } while (p != 1);
  sbox[0] = 0x63;

  if (sbox[0x01] != 0x7c || sbox[0x53] != 0xed || sbox[0xff] != 0x16) {
    fprintf(stderr, "gcm_dpi: S-box self-check failed\n");
  }
  sbox_ready = 1;
}

// Expand the cipher key into round keys as byte strings
static void expand_key(const uint8_t *key, int key256, uint8_t round_keys[15][16]) {
  static const uint8_t rcon[11] = {0x00, 0x01, 0x02, 0x04, 0x08, 0x10,
                                   0x20, 0x40, 0x80, 0x1b, 0x36};
  uint8_t words[60][4];
  int key_words = key256 ? 8 : 4;
  int rounds = key256 ? 14 : 10;
  int total = 4 * (rounds + 1);

  if (!sbox_ready) {
    init_sbox();
  }

  memset(round_keys, 0, 15 * 16);
  for (int i = 0; i < key_words; i++) {
    memcpy(words[i], key + 4 * i, 4);
  }

  for (int i = key_words; i < total; i++) {
    uint8_t temp[4];

    memcpy(temp, words[i - 1], 4);
    if (i % key_words == 0) {
      uint8_t first = temp[0];
      temp[0] = sbox[temp[1]] ^ rcon[i / key_words];
      temp[1] = sbox[temp[2]];
      temp[2] = sbox[temp[3]];
      temp[3] = sbox[first];
    } else if (key_words > 6 && i % key_words == 4) {
      for (int j = 0; j < 4; j++) {
        temp[j] = sbox[temp[j]];
      }
    }
    for (int j = 0; j < 4; j++) {
      words[i][j] = words[i - key_words][j] ^ temp[j];
    }
  }

  for (int round = 0; round <= rounds; round++) {
    for (int column = 0; column < 4; column++) {
      memcpy(&round_keys[round][4 * column], words[4 * round + column], 4);
    }
  }
}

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

// Vector bit access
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

// Round keys, H and H squared for a key job
void gcm_dpi_keys(const svBitVecVal *key, int key256, svBitVecVal *rk, svBitVecVal *h,
                  svBitVecVal *h2) {
  uint8_t key_bytes[32];
  uint8_t round_keys[15][16];
  uint8_t zero[16] = {0};
  uint8_t hash_key[16];
  uint8_t hash_key2[16];
  int length = 0;
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();

  get_key(key, key256, key_bytes);
  expand_key(key_bytes, key256, round_keys);
  for (int word = 0; word < 60; word++) {
    rk[word] = 0;
  }
  for (int round = 0; round < 15; round++) {
    set_block(rk, 128 * round, round_keys[round]);
  }

  EVP_EncryptInit_ex(ctx, key256 ? EVP_aes_256_ecb() : EVP_aes_128_ecb(), NULL, key_bytes, NULL);
  EVP_CIPHER_CTX_set_padding(ctx, 0);
  EVP_EncryptUpdate(ctx, hash_key, &length, zero, 16);
  EVP_CIPHER_CTX_free(ctx);
  gf128_mul(hash_key, hash_key, hash_key2);

  set_block(h, 0, hash_key);
  set_block(h2, 0, hash_key2);
}

// Load one 32-byte beat of plaintext
void gcm_dpi_put(int index, const svBitVecVal *beat) {
  for (int b = 0; b < 32 && 32 * index + b < TEXT_MAX; b++) {
    plain_text[32 * index + b] = get_byte(beat, 8 * b);
  }
}

// Read one 32-byte beat of ciphertext
void gcm_dpi_get(int index, svBitVecVal *beat) {
  for (int b = 0; b < 32; b++) {
    set_byte(beat, 8 * b, 32 * index + b < TEXT_MAX ? cipher_text[32 * index + b] : 0);
  }
}

// Encrypt the loaded text as RFC 4106 ESP and return the tag
void gcm_dpi_seal(const svBitVecVal *key, int key256, int salt, long long seq, int spi, int esn,
                  int text_len, svBitVecVal *tag) {
  uint8_t key_bytes[32];
  uint8_t nonce[12];
  uint8_t aad[12];
  uint8_t tag_bytes[16];
  int aad_len = esn ? 12 : 8;
  int length = 0;
  EVP_CIPHER_CTX *ctx = EVP_CIPHER_CTX_new();

  get_key(key, key256, key_bytes);
  put_be32(nonce, (uint32_t)salt);
  put_be32(nonce + 4, (uint32_t)((unsigned long long)seq >> 32));
  put_be32(nonce + 8, (uint32_t)seq);
  put_be32(aad, (uint32_t)spi);
  if (esn) {
    put_be32(aad + 4, (uint32_t)((unsigned long long)seq >> 32));
    put_be32(aad + 8, (uint32_t)seq);
  } else {
    put_be32(aad + 4, (uint32_t)seq);
  }

  memset(cipher_text, 0, sizeof(cipher_text));
  EVP_EncryptInit_ex(ctx, key256 ? EVP_aes_256_gcm() : EVP_aes_128_gcm(), NULL, NULL, NULL);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_SET_IVLEN, 12, NULL);
  EVP_EncryptInit_ex(ctx, NULL, NULL, key_bytes, nonce);
  EVP_EncryptUpdate(ctx, NULL, &length, aad, aad_len);
  EVP_EncryptUpdate(ctx, cipher_text, &length, plain_text, text_len);
  EVP_EncryptFinal_ex(ctx, cipher_text + length, &length);
  EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag_bytes);
  EVP_CIPHER_CTX_free(ctx);

  set_block(tag, 0, tag_bytes);
}

#ifdef __cplusplus
}
#endif
