#ifndef SPT_MODEL_DPI_H
#define SPT_MODEL_DPI_H

#include <stdint.h>

// DPI-C entry points of the bit-exact model for unit testbenches.
//
// Every array is a fixed-size unpacked array on the SystemVerilog side, which DPI-C passes as a
// pointer to its first element. A complex code packed as spt_cplx16_t is one 32-bit int with I
// in bits [15:0] and Q in bits [31:16]. A 256-bit record word is eight ints, int i holding bits
// [32i+31:32i], and record word w starts at int 8w. Unused entries of output arrays are written
// with 0.
//
//   import "DPI-C" function void spt_model_job(
//       input int elems, input int group, input int layers, input int qam_word, input int nvar,
//       input int list, input int sparse, input int budget, input int clip, input int threshold,
//       input int budget_cap, output int fault, output int budget_eff, output int sigma,
//       output int inv_mant, output int inv_shift, output longint clip_radius,
//       output longint thr_radius);
//
//   import "DPI-C" function void spt_model_qrd_group(
//       input int layers, input int qam_word, input int nvar, input int tag, input int list,
//       input int sparse, input int budget, input int clip, input int threshold,
//       input bit [31:0] chan[512], output int perm[8], output bit [31:0] q[512],
//       output int r[128], output bit [31:0] slot[88], output int slot_words);
//
//   import "DPI-C" function void spt_model_rotate(
//       input int layers, input bit [31:0] q[512], input bit [31:0] y[64], output int ybar[16]);
//
//   import "DPI-C" function int spt_model_element(
//       input bit [31:0] words[104], output int llr[64], output int bytes, output int exhausted,
//       output int nodes);
//
//   import "DPI-C" function int spt_model_set_apri(
//       input bit [31:0] words[120], input int flagged, input int apri[64],
//       output bit [31:0] out[120], output int word_count);
//
//   import "DPI-C" function int spt_model_search(
//       input bit [31:0] words[120], output int llr[64], output int posterior[64], output int bytes,
//       output int exhausted, output int nodes);
//
// spt_model_job returns the validation code and per-job constants of a descriptor, with the
// per-layer QAM codes packed as in DESC_QAM.
//
// spt_model_qrd_group runs the sorted regularized QR of one group. chan holds H column by column
// (int 64j+i is row i of original layer j), exactly the channel-stream beats of one matrix. perm[k]
// is the original layer of sorted layer k. q holds the top 64 rows of the Q column of sorted layer k
// at ints 64k to 64k+63 (F15). r holds R F4 with re at 2(8k+m) and im at 2(8k+m)+1 for m >= k.
// slot holds the R slot record (slot_words words), whose header carries the given job parameters
// and min(budget, 2^20-1) as the budget.
//
// spt_model_rotate forms ybar (F4, re at 2k and im at 2k+1) from the Q columns and the 64 received
// codes of one element.
//
// spt_model_element searches one element from its load record (load_words(n) words). llr gets
// the LLR bytes as signed values in output bit order. It returns 0, or 1 when the record's layer
// count or list size is out of range (nothing else is written then). It reads 13 words, so it also
// returns 1 for a flagged record longer than that (7 and 8 layers).
//
// spt_model_set_apri takes a load record, flagged or not, and writes it to out as an element of a
// flagged job (flagged = 1) with the a-priori bytes apri, or as an unflagged element (flagged = 0).
// apri[i] is the a-priori LLR of output bit i (the low 8 bits of each int, two's complement), as
// the a-priori stream carries it; entries from the element's coded bit count on are ignored.
// word_count is elem_load_words(n, flagged). It returns 0, or 1 when the layer count is out of range.
//
// spt_model_search is spt_model_element for a record of up to 15 words, flagged or not. posterior
// gets the posterior LLR LD (magnitude up to 255) and llr the output bytes, which are the extrinsic
// LLRs of a flagged element.

#ifdef __cplusplus
extern "C" {
#endif

void spt_model_job(int elems, int group, int layers, int qam_word, int nvar, int list, int sparse, int budget, int clip,
                   int threshold, int budget_cap, int* fault, int* budget_eff, int* sigma, int* inv_mant,
                   int* inv_shift, long long* clip_radius, long long* thr_radius);

void spt_model_qrd_group(int layers, int qam_word, int nvar, int tag, int list, int sparse, int budget, int clip,
                         int threshold, const uint32_t* chan, int* perm, uint32_t* q, int* r, uint32_t* slot,
                         int* slot_words);

void spt_model_rotate(int layers, const uint32_t* q, const uint32_t* y, int* ybar);

int spt_model_element(const uint32_t* words, int* llr, int* bytes, int* exhausted, int* nodes);

int spt_model_set_apri(const uint32_t* words, int flagged, const int* apri, uint32_t* out, int* word_count);

int spt_model_search(const uint32_t* words, int* llr, int* posterior, int* bytes, int* exhausted, int* nodes);

#ifdef __cplusplus
}
#endif

#endif
