#include <setjmp.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include <jpeglib.h>

struct strict_error {
  struct jpeg_error_mgr manager;
  jmp_buf escape;
};

static void fail_exit(j_common_ptr cinfo) {
  struct strict_error *error = (struct strict_error *)cinfo->err;
  char text[JMSG_LENGTH_MAX];
  (*cinfo->err->format_message)(cinfo, text);
  fprintf(stderr, "libjpeg error: %s\n", text);
  longjmp(error->escape, 1);
}

/* warnings (corrupt data, extraneous bytes) end the run too, so a damaged stream cannot pass */
static void fail_on_warning(j_common_ptr cinfo, int level) {
  if (level < 0) {
    fail_exit(cinfo);
  }
}

static unsigned int round_up(unsigned int value, unsigned int step) {
  return (value + step - 1) / step * step;
}

/* baseline file from libjpeg-turbo's defaults (Annex K tables), for checks of the model's tables and decoder */
static int write_sample(const char *path, int width, int height, int gray, int restart_rows) {
  FILE *output = fopen(path, "wb");
  if (!output) {
    perror(path);
    return 2;
  }
  struct jpeg_compress_struct cinfo;
  struct strict_error error;
  cinfo.err = jpeg_std_error(&error.manager);
  error.manager.error_exit = fail_exit;
  if (setjmp(error.escape)) {
    jpeg_destroy_compress(&cinfo);
    return 1;
  }
  jpeg_create_compress(&cinfo);
  jpeg_stdio_dest(&cinfo, output);
  cinfo.image_width = width;
  cinfo.image_height = height;
  cinfo.input_components = gray ? 1 : 3;
  cinfo.in_color_space = gray ? JCS_GRAYSCALE : JCS_YCbCr;
  jpeg_set_defaults(&cinfo);
  jpeg_set_colorspace(&cinfo, gray ? JCS_GRAYSCALE : JCS_YCbCr);
  cinfo.write_JFIF_header = FALSE;
  cinfo.optimize_coding = FALSE;
  cinfo.restart_in_rows = restart_rows;
  jpeg_start_compress(&cinfo, TRUE);

  JSAMPLE *line = malloc((size_t)width * cinfo.input_components);
  unsigned int seed = 12345;
  while (cinfo.next_scanline < cinfo.image_height) {
    for (int i = 0; i < width * cinfo.input_components; i++) {
      seed = seed * 1103515245u + 12345u;
      line[i] = (JSAMPLE)((seed >> 16) & 0xFF);
    }
    JSAMPROW rows[1] = {line};
    jpeg_write_scanlines(&cinfo, rows, 1);
  }
  jpeg_finish_compress(&cinfo);
  jpeg_destroy_compress(&cinfo);
  free(line);
  fclose(output);
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 7 && strcmp(argv[1], "-w") == 0) {
    return write_sample(argv[2], atoi(argv[3]), atoi(argv[4]), atoi(argv[5]), atoi(argv[6]));
  }
  if (argc != 3) {
    fprintf(stderr, "usage: %s in.jpg out.bin | -w out.jpg width height gray restart_rows\n", argv[0]);
    return 2;
  }
  FILE *input = fopen(argv[1], "rb");
  if (!input) {
    perror(argv[1]);
    return 2;
  }
  FILE *output = fopen(argv[2], "wb");
  if (!output) {
    perror(argv[2]);
    return 2;
  }

  struct jpeg_decompress_struct cinfo;
  struct strict_error error;
  cinfo.err = jpeg_std_error(&error.manager);
  error.manager.error_exit = fail_exit;
  error.manager.emit_message = fail_on_warning;
  if (setjmp(error.escape)) {
    jpeg_destroy_decompress(&cinfo);
    return 1;
  }

  jpeg_create_decompress(&cinfo);
  jpeg_stdio_src(&cinfo, input);
  jpeg_read_header(&cinfo, TRUE);
  jvirt_barray_ptr *arrays = jpeg_read_coefficients(&cinfo);

  /* text header of component count and per component id, h, v, block rows, block columns,
     then the blocks as JCOEF in natural order */
  fprintf(output, "%d\n", cinfo.num_components);
  for (int ci = 0; ci < cinfo.num_components; ci++) {
    jpeg_component_info *comp = &cinfo.comp_info[ci];
    unsigned int rows = round_up(comp->height_in_blocks, comp->v_samp_factor);
    unsigned int columns = round_up(comp->width_in_blocks, comp->h_samp_factor);
    fprintf(output, "%d %d %d %u %u\n", comp->component_id, comp->h_samp_factor, comp->v_samp_factor,
            rows, columns);
  }
  for (int ci = 0; ci < cinfo.num_components; ci++) {
    jpeg_component_info *comp = &cinfo.comp_info[ci];
    unsigned int rows = round_up(comp->height_in_blocks, comp->v_samp_factor);
    unsigned int columns = round_up(comp->width_in_blocks, comp->h_samp_factor);
    for (unsigned int row = 0; row < rows; row++) {
      JBLOCKARRAY line = (*cinfo.mem->access_virt_barray)((j_common_ptr)&cinfo, arrays[ci], row, 1, FALSE);
      if (fwrite(line[0], sizeof(JBLOCK), columns, output) != columns) {
        fprintf(stderr, "write failed\n");
        return 2;
      }
    }
  }

  jpeg_finish_decompress(&cinfo);
  jpeg_destroy_decompress(&cinfo);
  fclose(input);
  fclose(output);
  return 0;
}
