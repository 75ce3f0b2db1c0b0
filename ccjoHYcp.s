	.file	"dor_iss.c"
	.text
	.type	region_of, @function
region_of:
.LFB26:
	.cfi_startproc
	movl	%esi, %edx
	subl	(%rdi), %edx
	movl	$1, %eax
	cmpl	4(%rdi), %edx
	jb	.L1
	movl	%esi, %edx
	subl	8(%rdi), %edx
	movl	$2, %eax
	cmpl	12(%rdi), %edx
	jb	.L1
	movl	%esi, %eax
	andl	$-4, %eax
	cmpl	20(%rdi), %eax
	je	.L5
	movl	16(%rdi), %eax
	testl	%eax, %eax
	je	.L1
	leal	-536870912(%rsi), %edx
	movl	$3, %eax
	cmpl	$65535, %edx
	jbe	.L1
	leal	-1073741824(%rsi), %edx
	movl	$4, %eax
	cmpl	$1073741823, %edx
	jbe	.L1
	movl	%esi, %eax
	sarl	$31, %eax
	andl	$5, %eax
	ret
.L5:
	movl	$5, %eax
.L1:
	ret
	.cfi_endproc
.LFE26:
	.size	region_of, .-region_of
	.type	pmp_allows, @function
pmp_allows:
.LFB41:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movl	%ecx, %r11d
	movl	%esi, %r9d
	movl	%edx, %edx
	leaq	(%rdx,%r9), %rsi
	movl	$0, %edx
.L21:
	movzbl	180(%rdi,%rdx), %r10d
	movl	%r10d, %eax
	shrl	$3, %eax
	andl	$3, %eax
	je	.L10
	cmpl	$1, %eax
	je	.L28
	cmpl	$2, %eax
	jne	.L14
	movl	188(%rdi,%rdx,4), %eax
	salq	$2, %rax
	leaq	4(%rax), %rcx
.L13:
	cmpq	%rsi, %rax
	jnb	.L10
	cmpq	%rcx, %r9
	jnb	.L10
	cmpq	%rax, %r9
	jb	.L23
	cmpq	%rsi, %rcx
	jb	.L23
	cmpl	$3, %r8d
	je	.L29
.L18:
	movl	%r10d, %eax
	andl	$1, %eax
	testl	%r11d, %r11d
	je	.L9
	movl	%r10d, %edx
	shrb	$2, %dl
	movl	%edx, %eax
	andl	$1, %eax
	shrb	%r10b
	andl	$1, %r10d
	movl	%eax, %edx
	cmpl	$1, %r11d
	movl	%r10d, %eax
	cmovne	%edx, %eax
.L9:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L28:
	.cfi_restore_state
	movl	$0, %eax
	testl	%edx, %edx
	je	.L12
	movl	184(%rdi,%rdx,4), %eax
	salq	$2, %rax
.L12:
	movl	188(%rdi,%rdx,4), %ecx
	salq	$2, %rcx
	jmp	.L13
.L14:
	movl	188(%rdi,%rdx,4), %ecx
	movl	%ecx, %ebp
	andl	$1, %ecx
	je	.L15
	movl	$0, %ecx
.L16:
	addl	$1, %ecx
	cmpl	$32, %ecx
	je	.L15
	btq	%rcx, %rbp
	jc	.L16
.L15:
	movl	$1, %ebx
	movq	%rbx, %rax
	salq	%cl, %rax
	negq	%rax
	andq	%rbp, %rax
	salq	$2, %rax
	addl	$3, %ecx
	salq	%cl, %rbx
	leaq	(%rbx,%rax), %rcx
	jmp	.L13
.L29:
	movl	$1, %eax
	testb	%r10b, %r10b
	js	.L18
	jmp	.L9
.L10:
	addq	$1, %rdx
	cmpq	$8, %rdx
	jne	.L21
	cmpl	$3, %r8d
	sete	%al
	movzbl	%al, %eax
	jmp	.L9
.L23:
	movl	$0, %eax
	jmp	.L9
	.cfi_endproc
.LFE41:
	.size	pmp_allows, .-pmp_allows
	.type	mem_byte, @function
mem_byte:
.LFB27:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	%edx, %r12d
	call	region_of
	cmpl	$2, %eax
	je	.L31
	cmpl	$4, %eax
	je	.L32
	movl	$0, %edx
	cmpl	$1, %eax
	je	.L37
.L30:
	movq	%rdx, %rax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L37:
	.cfi_restore_state
	movl	%ebp, %edx
	subl	(%rbx), %edx
	addq	256(%rbx), %rdx
	jmp	.L30
.L31:
	movl	%ebp, %edx
	subl	8(%rbx), %edx
	addq	264(%rbx), %rdx
	jmp	.L30
.L32:
	leal	-1073741824(%rbp), %r13d
	shrl	$12, %r13d
	movl	%r13d, %r13d
	movq	272(%rbx), %rax
	leaq	(%rax,%r13,8), %r14
	movq	(%r14), %rdx
	testq	%rdx, %rdx
	je	.L38
.L34:
	movq	272(%rbx), %rax
	andl	$4095, %ebp
	movq	%rbp, %rdx
	addq	(%rax,%r13,8), %rdx
	jmp	.L30
.L38:
	testl	%r12d, %r12d
	je	.L30
	movl	$1, %esi
	movl	$4096, %edi
	call	calloc@PLT
	movq	%rax, (%r14)
	jmp	.L34
	.cfi_endproc
.LFE27:
	.size	mem_byte, .-mem_byte
	.type	word_put, @function
word_put:
.LFB29:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	%rdi, %r13
	movl	%edx, %r14d
	movl	%ecx, %ebp
	movl	$0, %ebx
	andl	$-4, %esi
	movl	%esi, %r12d
	jmp	.L41
.L40:
	addl	$1, %ebx
	cmpl	$4, %ebx
	je	.L44
.L41:
	btl	%ebx, %ebp
	jnc	.L40
	leal	(%r12,%rbx), %esi
	movl	$1, %edx
	movq	%r13, %rdi
	call	mem_byte
	testq	%rax, %rax
	je	.L40
	leal	0(,%rbx,8), %ecx
	movl	%r14d, %edx
	shrl	%cl, %edx
	movb	%dl, (%rax)
	jmp	.L40
.L44:
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE29:
	.size	word_put, .-word_put
	.type	word_get, @function
word_get:
.LFB28:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %r13
	movl	$0, %ebx
	movl	$0, %ebp
	andl	$-4, %esi
	movl	%esi, %r12d
	jmp	.L47
.L52:
	movzbl	(%rax), %edx
.L46:
	leal	0(,%rbx,8), %ecx
	sall	%cl, %edx
	orl	%edx, %ebp
	addl	$1, %ebx
	cmpl	$4, %ebx
	je	.L51
.L47:
	leal	(%r12,%rbx), %esi
	movl	$0, %edx
	movq	%r13, %rdi
	call	mem_byte
	movl	$0, %edx
	testq	%rax, %rax
	jne	.L52
	jmp	.L46
.L51:
	movl	%ebp, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE28:
	.size	word_get, .-word_get
	.type	fetch_parcel, @function
fetch_parcel:
.LFB43:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %r13
	movl	%esi, %ebx
	movq	%rdx, %r12
	call	region_of
	movl	%eax, %ebp
	movl	$0, %eax
	cmpl	$1, %ebp
	jne	.L53
	leaq	24(%r13), %rdi
	movl	156(%r13), %r8d
	movl	$2, %ecx
	movl	$2, %edx
	movl	%ebx, %esi
	call	pmp_allows
	testl	%eax, %eax
	jne	.L57
.L53:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L57:
	.cfi_restore_state
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	word_get
	andl	$2, %ebx
	leal	0(,%rbx,8), %ecx
	shrl	%cl, %eax
	andl	$65535, %eax
	movl	%eax, (%r12)
	movl	%ebp, %eax
	jmp	.L53
	.cfi_endproc
.LFE43:
	.size	fetch_parcel, .-fetch_parcel
	.type	data_check, @function
data_check:
.LFB51:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	movl	%esi, %ebp
	movl	%ecx, %r14d
	movq	%r8, %r12
	movl	$1, %r13d
	movl	%edx, %ecx
	sall	%cl, %r13d
	movl	156(%rdi), %r15d
	leal	-1(%r13), %eax
	testl	%esi, %eax
	jne	.L71
	movq	%rdi, %rbx
	cmpl	$0, 172(%rdi)
	je	.L62
	movl	168(%rdi), %r15d
.L62:
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	region_of
	testl	%eax, %eax
	je	.L63
	leaq	24(%rbx), %rdi
	movl	%r15d, %r8d
	movl	%r14d, %ecx
	movl	%r13d, %edx
	movl	%ebp, %esi
	call	pmp_allows
	movl	%eax, %edx
	movl	$1, %eax
	testl	%edx, %edx
	je	.L63
.L58:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L71:
	.cfi_restore_state
	cmpl	$1, %r14d
	sbbl	%edx, %edx
	andl	$-2, %edx
	addl	$6, %edx
	movl	(%r8), %eax
	testl	%eax, %eax
	jne	.L66
	movl	$1, (%r8)
	movl	%edx, 4(%r8)
	movl	%esi, 8(%r12)
	jmp	.L58
.L63:
	cmpl	$1, %r14d
	sbbl	%edx, %edx
	andl	$-2, %edx
	addl	$7, %edx
	movl	(%r12), %eax
	testl	%eax, %eax
	jne	.L69
	movl	$1, (%r12)
	movl	%edx, 4(%r12)
	movl	%ebp, 8(%r12)
	jmp	.L58
.L66:
	movl	$0, %eax
	jmp	.L58
.L69:
	movl	$0, %eax
	jmp	.L58
	.cfi_endproc
.LFE51:
	.size	data_check, .-data_check
	.type	dev_value, @function
dev_value:
.LFB50:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	%edx, %r12d
	movl	556(%rdi), %edx
	testl	%edx, %edx
	jne	.L80
	movl	%esi, %ebx
	movl	%ecx, %ebp
	movq	280(%rdi), %rax
	testq	%rax, %rax
	je	.L75
	andl	$-4, %esi
	movq	288(%rdi), %rdi
	call	*%rax
	andl	$3, %ebx
	leal	0(,%rbx,8), %ecx
	shrl	%cl, %eax
	testl	%r12d, %r12d
	je	.L81
	cmpl	$1, %r12d
	jne	.L72
	testl	%ebp, %ebp
	movswl	%ax, %edx
	movzwl	%ax, %eax
	cmovne	%edx, %eax
	jmp	.L72
.L80:
	movl	552(%rdi), %ecx
	movl	%ecx, %eax
	movl	296(%rdi,%rax,4), %eax
	addl	$1, %ecx
	andl	$63, %ecx
	movl	%ecx, 552(%rdi)
	subl	$1, %edx
	movl	%edx, 556(%rdi)
.L72:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L81:
	.cfi_restore_state
	testl	%ebp, %ebp
	movsbl	%al, %edx
	movzbl	%al, %eax
	cmovne	%edx, %eax
	jmp	.L72
.L75:
	movl	$1, 64(%r8)
	movl	%edx, %eax
	jmp	.L72
	.cfi_endproc
.LFE50:
	.size	dev_value, .-dev_value
	.globl	dor_iss_default_map
	.type	dor_iss_default_map, @function
dor_iss_default_map:
.LFB25:
	.cfi_startproc
	movl	$0, (%rdi)
	cmpl	$1, %esi
	sbbl	%eax, %eax
	andl	$32768, %eax
	addl	$32768, %eax
	movl	%eax, 4(%rdi)
	movl	$268435456, 8(%rdi)
	movl	%eax, 12(%rdi)
	movl	$1, 16(%rdi)
	movl	$-2147483648, 20(%rdi)
	ret
	.cfi_endproc
.LFE25:
	.size	dor_iss_default_map, .-dor_iss_default_map
	.globl	dor_iss_mem_write
	.type	dor_iss_mem_write, @function
dor_iss_mem_write:
.LFB30:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	%edx, %r12d
	call	region_of
	leal	-1(%rax), %edx
	cmpl	$1, %edx
	jbe	.L89
	cmpl	$4, %eax
	jne	.L88
.L89:
	movl	$15, %ecx
	movl	%r12d, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	word_put
	movl	$0, %eax
.L85:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L88:
	.cfi_restore_state
	movl	$-1, %eax
	jmp	.L85
	.cfi_endproc
.LFE30:
	.size	dor_iss_mem_write, .-dor_iss_mem_write
	.globl	dor_iss_mem_read
	.type	dor_iss_mem_read, @function
dor_iss_mem_read:
.LFB31:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movq	%rdx, %r12
	call	region_of
	leal	-1(%rax), %edx
	cmpl	$1, %edx
	jbe	.L95
	cmpl	$4, %eax
	jne	.L94
.L95:
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	word_get
	movl	%eax, (%r12)
	movl	$0, %eax
.L91:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L94:
	.cfi_restore_state
	movl	$-1, %eax
	jmp	.L91
	.cfi_endproc
.LFE31:
	.size	dor_iss_mem_read, .-dor_iss_mem_read
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	"r"
	.text
	.globl	dor_iss_load_hex
	.type	dor_iss_load_hex, @function
dor_iss_load_hex:
.LFB32:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$136, %rsp
	.cfi_def_cfa_offset 192
	movq	%rdi, %r13
	movq	%rsi, %rdi
	movl	%edx, %r15d
	leaq	.LC0(%rip), %rsi
	call	fopen@PLT
	testq	%rax, %rax
	je	.L108
	movq	%rax, %rbp
	movl	%r15d, %r12d
	movabsq	$140737488356353, %r14
	jmp	.L99
.L101:
	cmpb	$64, %al
	je	.L113
	movl	$16, %edx
	movl	$0, %esi
	call	strtoul@PLT
	movl	%eax, %edx
	movl	%r12d, %esi
	movq	%r13, %rdi
	call	dor_iss_mem_write@PLT
	testl	%eax, %eax
	jne	.L114
	addl	$4, %r12d
.L99:
	movq	%rsp, %rbx
.L102:
	movq	%rbp, %rdx
	movl	$128, %esi
	movq	%rbx, %rdi
	call	fgets@PLT
	testq	%rax, %rax
	je	.L106
	movzbl	(%rsp), %eax
	cmpb	$32, %al
	je	.L109
	movq	%rsp, %rdi
	cmpb	$9, %al
	jne	.L107
.L109:
	movq	%rsp, %rdi
.L111:
	addq	$1, %rdi
	movzbl	(%rdi), %eax
	cmpb	$32, %al
	je	.L111
	cmpb	$9, %al
	je	.L111
.L107:
	cmpb	$47, %al
	ja	.L101
	btq	%rax, %r14
	jc	.L102
	jmp	.L101
.L113:
	addq	$1, %rdi
	movl	$16, %edx
	movl	$0, %esi
	call	strtoul@PLT
	leal	(%r15,%rax,4), %r12d
	jmp	.L99
.L114:
	movq	%rbp, %rdi
	call	fclose@PLT
	movl	$-1, %eax
	jmp	.L97
.L106:
	movq	%rbp, %rdi
	call	fclose@PLT
	movl	$0, %eax
.L97:
	addq	$136, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L108:
	.cfi_restore_state
	movl	$-1, %eax
	jmp	.L97
	.cfi_endproc
.LFE32:
	.size	dor_iss_load_hex, .-dor_iss_load_hex
	.globl	dor_iss_free
	.type	dor_iss_free, @function
dor_iss_free:
.LFB34:
	.cfi_startproc
	testq	%rdi, %rdi
	je	.L120
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	$0, %ebx
.L117:
	movq	272(%rbp), %rax
	movq	(%rax,%rbx), %rdi
	call	free@PLT
	addq	$8, %rbx
	cmpq	$2097152, %rbx
	jne	.L117
	movq	272(%rbp), %rdi
	call	free@PLT
	movq	256(%rbp), %rdi
	call	free@PLT
	movq	264(%rbp), %rdi
	call	free@PLT
	movq	576(%rbp), %rdi
	call	free@PLT
	movq	%rbp, %rdi
	call	free@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L120:
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE34:
	.size	dor_iss_free, .-dor_iss_free
	.globl	dor_iss_reset
	.type	dor_iss_reset, @function
dor_iss_reset:
.LFB35:
	.cfi_startproc
	movq	%rdi, %rdx
	movq	$0, 24(%rdi)
	movq	$0, 248(%rdi)
	leaq	32(%rdi), %rdi
	andq	$-8, %rdi
	movl	%edx, %eax
	subl	%edi, %eax
	leal	256(%rax), %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movl	(%rdx), %eax
	movl	%eax, 152(%rdx)
	movl	$3, 156(%rdx)
	movl	$0, 552(%rdx)
	movl	$0, 556(%rdx)
	movl	$0, 560(%rdx)
	movl	$0, 568(%rdx)
	movl	$0, 584(%rdx)
	movl	$0, 588(%rdx)
	ret
	.cfi_endproc
.LFE35:
	.size	dor_iss_reset, .-dor_iss_reset
	.globl	dor_iss_new
	.type	dor_iss_new, @function
dor_iss_new:
.LFB33:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	$592, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rbx
	movdqu	0(%rbp), %xmm0
	movups	%xmm0, (%rax)
	movq	16(%rbp), %rax
	movq	%rax, 16(%rbx)
	movl	4(%rbp), %edi
	movl	$1, %esi
	call	calloc@PLT
	movq	%rax, 256(%rbx)
	movl	12(%rbp), %edi
	movl	$1, %esi
	call	calloc@PLT
	movq	%rax, 264(%rbx)
	movl	$8, %esi
	movl	$262144, %edi
	call	calloc@PLT
	movq	%rax, 272(%rbx)
	movl	$256, %esi
	movl	$4096, %edi
	call	calloc@PLT
	movq	%rax, 576(%rbx)
	movq	%rbx, %rdi
	call	dor_iss_reset@PLT
	movq	%rbx, %rax
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE33:
	.size	dor_iss_new, .-dor_iss_new
	.globl	dor_iss_set_dev_handler
	.type	dor_iss_set_dev_handler, @function
dor_iss_set_dev_handler:
.LFB36:
	.cfi_startproc
	movq	%rsi, 280(%rdi)
	movq	%rdx, 288(%rdi)
	ret
	.cfi_endproc
.LFE36:
	.size	dor_iss_set_dev_handler, .-dor_iss_set_dev_handler
	.globl	dor_iss_push_dev
	.type	dor_iss_push_dev, @function
dor_iss_push_dev:
.LFB37:
	.cfi_startproc
	movl	556(%rdi), %eax
	cmpl	$63, %eax
	ja	.L127
	movl	%eax, %edx
	addl	552(%rdi), %edx
	andl	$63, %edx
	movl	%esi, 296(%rdi,%rdx,4)
	addl	$1, %eax
	movl	%eax, 556(%rdi)
.L127:
	ret
	.cfi_endproc
.LFE37:
	.size	dor_iss_push_dev, .-dor_iss_push_dev
	.globl	dor_iss_set_irq
	.type	dor_iss_set_irq, @function
dor_iss_set_irq:
.LFB38:
	.cfi_startproc
	movl	$1, 560(%rdi)
	movl	%esi, 564(%rdi)
	ret
	.cfi_endproc
.LFE38:
	.size	dor_iss_set_irq, .-dor_iss_set_irq
	.globl	dor_iss_set_load_fault
	.t