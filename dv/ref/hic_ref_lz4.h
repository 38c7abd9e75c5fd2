/* ========================================================================== */
/* hic_ref_lz4.h : reference model of the compressor parse                    */
/* ========================================================================== */
#ifndef HIC_REF_LZ4_H
#define HIC_REF_LZ4_H

#define HIC_REF_PAGE_BYTES 4096
#define HIC_REF_BLOCK_MAX  3584

/* Block the specification predicts for a page, 0 for an all-zero page. The
   full length is returned even past 3,584 bytes, and at most cap bytes are
   written. */
int hic_ref_lz4_block(const unsigned char *page, unsigned char *block, int cap);

/* Builds a page whose predicted block is exactly target_len bytes. Returns 0
   on success and -1 when no page was found. */
int hic_ref_lz4_find_page(int target_len, unsigned seed, unsigned char *page);

#endif
