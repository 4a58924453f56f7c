/* Prints the build parameters a case needs as NAME=VALUE, each behind OPTION if given */
#include <stdio.h>
#include "akb_gen.h"

int main(int argc, char **argv)
{
    static const char *names[] = {"MAX_WIDTH_MBS", "CABAC_EN", "TRANSFORM_8X8_EN", "HIGH422_EN"};
    const char *option;
    akb_gen *g;

    if (argc != 2 && argc != 3) {
        fprintf(stderr, "usage: %s CASE [OPTION]\n", argv[0]);
        return 2;
    }
    g = akb_gen_new(argv[1], 1);
    if (!g) {
        fprintf(stderr, "%s: cannot open case %s\n", argv[0], argv[1]);
        return 1;
    }
    option = argc == 3 ? argv[2] : "";
    for (unsigned i = 0; i < sizeof names / sizeof names[0]; i++)
        printf("%s%s%s=%d", i ? " " : "", option, names[i], akb_gen_build_param(g, names[i]));
    printf("\n");
    akb_gen_free(g);
    return 0;
}
