-F ../lao.f
