#!/usr/bin/env python3
"""Cross-check the sealed-record vectors against OpenSSL's libcrypto."""
import ctypes
import ctypes.util
import sys

WORDS_PER_VECTOR = 40
EVP_CTRL_GCM_GET_TAG = 0x10


def load_libcrypto():
    name = ctypes.util.find_library("crypto")
    if name is None:
        sys.exit("check_gcm_vectors: libcrypto not found")
    lib = ctypes.CDLL(name)
    for function in ("EVP_aes_256_gcm", "EVP_aes_256_ecb"):
        getattr(lib, function).restype = ctypes.c_void_p
    lib.EVP_CIPHER_CTX_new.restype = ctypes.c_void_p
    lib.EVP_CIPHER_CTX_free.argtypes = [ctypes.c_void_p]
    lib.EVP_EncryptInit_ex.argtypes = [ctypes.c_void_p] * 5
    lib.EVP_EncryptUpdate.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.POINTER(ctypes.c_int),
                                      ctypes.c_char_p, ctypes.c_int]
    lib.EVP_EncryptFinal_ex.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.POINTER(ctypes.c_int)]
    lib.EVP_CIPHER_CTX_ctrl.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_int, ctypes.c_void_p]
    lib.EVP_CIPHER_CTX_set_padding.argtypes = [ctypes.c_void_p, ctypes.c_int]
    return lib


def check(result, what):
    if result != 1:
        sys.exit(f"check_gcm_vectors: {what} failed")


def openssl_ecb(lib, key, block):
    ctx = lib.EVP_CIPHER_CTX_new()
    check(lib.EVP_EncryptInit_ex(ctx, lib.EVP_aes_256_ecb(), None, key, None), "ECB init")
    lib.EVP_CIPHER_CTX_set_padding(ctx, 0)
    out = ctypes.create_string_buffer(32)
    length = ctypes.c_int(0)
    check(lib.EVP_EncryptUpdate(ctx, out, ctypes.byref(length), block, len(block)), "ECB update")
    lib.EVP_CIPHER_CTX_free(ctx)
    return out.raw[:16]


def openssl_gcm(lib, key, iv, aad, plaintext):
    ctx = lib.EVP_CIPHER_CTX_new()
    check(lib.EVP_EncryptInit_ex(ctx, lib.EVP_aes_256_gcm(), None, None, None), "GCM init")
    check(lib.EVP_EncryptInit_ex(ctx, None, None, key, iv), "GCM key")
    length = ctypes.c_int(0)
    check(lib.EVP_EncryptUpdate(ctx, None, ctypes.byref(length), aad, len(aad)), "GCM AAD")
    out = ctypes.create_string_buffer(len(plaintext) + 16)
    check(lib.EVP_EncryptUpdate(ctx, out, ctypes.byref(length), plaintext, len(plaintext)), "GCM update")
    ciphertext = out.raw[:length.value]
    check(lib.EVP_EncryptFinal_ex(ctx, out, ctypes.byref(length)), "GCM final")
    tag = ctypes.create_string_buffer(16)
    check(lib.EVP_CIPHER_CTX_ctrl(ctx, EVP_CTRL_GCM_GET_TAG, 16, tag), "GCM tag")
    lib.EVP_CIPHER_CTX_free(ctx)
    return ciphertext, tag.raw


def main():
    path = sys.argv[1]
    words = [bytes.fromhex(line.strip()) for line in open(path)
             if line.strip() and not line.startswith("//")]
    if not words or len(words) % WORDS_PER_VECTOR:
        sys.exit(f"check_gcm_vectors: {path} holds {len(words)} words, not a whole number of vectors")
    lib = load_libcrypto()
    failures = 0
    for index in range(len(words) // WORDS_PER_VECTOR):
        w = words[index * WORDS_PER_VECTOR:(index + 1) * WORDS_PER_VECTOR]
        key, j0, aad = w[0] + w[1], w[2], w[3]
        plaintext, ciphertext, tag = b"".join(w[6:22]), b"".join(w[22:38]), w[39]
        got_ciphertext, got_tag = openssl_gcm(lib, key, j0[:12], aad, plaintext)
        ok = (got_ciphertext == ciphertext and got_tag == tag and j0[12:] == b"\x00\x00\x00\x01"
              and openssl_ecb(lib, key, bytes(16)) == w[4] and openssl_ecb(lib, key, j0) == w[5])
        if not ok:
            failures += 1
            print(f"check_gcm_vectors: vector {index} disagrees with OpenSSL")
    total = len(words) // WORDS_PER_VECTOR
    print(f"check_gcm_vectors: {total - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
